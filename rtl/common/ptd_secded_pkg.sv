package ptd_secded_pkg;

  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;

  typedef logic [SECDED_CHECK_W-1:0] column_t;
  typedef column_t [SECDED_DATA_W-1:0] column_table_t;

  // Hsiao columns of the data bits: the 56 weight-3 patterns in lexicographic
  // order, then the eight rotations of 8'h1F, which give every check bit 26
  // data bits. Check bit i has the weight-1 column (1 << i).
  function automatic column_table_t data_columns();
    column_table_t columns;
    int unsigned   index;
    index = 0;
    for (int a = 0; a < 8; a++) begin
      for (int b = a + 1; b < 8; b++) begin
        for (int c = b + 1; c < 8; c++) begin
          columns[index] = column_t'((1 << a) | (1 << b) | (1 << c));
          index++;
        end
      end
    end
    for (int r = 0; r < 8; r++) begin
      columns[56+r] = column_t'(((8'h1F << r) | (8'h1F >> (8 - r))) & 8'hFF);
    end
    return columns;
  endfunction

  localparam column_table_t DATA_COLUMNS = data_columns();

  function automatic column_t check_bits(input logic [SECDED_DATA_W-1:0] data);
    column_t check;
    check = '0;
    for (int j = 0; j < SECDED_DATA_W; j++) begin
      check ^= data[j] ? DATA_COLUMNS[j] : '0;
    end
    return check;
  endfunction

endpackage
