package ptd_formal_pkg;

  // reset port type of the units under proof
  typedef ptd_pkg::rst_tree_t reset_t;

  function automatic reset_t reset_of(input logic rst_n);
    return rst_n ? reset_t'('1) : reset_t'('0);
  endfunction

endpackage
