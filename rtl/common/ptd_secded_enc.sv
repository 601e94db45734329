module ptd_secded_enc
  import ptd_secded_pkg::*;
(
    input  logic [63:0] data,
    output logic [71:0] code
);

  assign code = {check_bits(data), data};

endmodule
