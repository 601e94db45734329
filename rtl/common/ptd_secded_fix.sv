module ptd_secded_fix
  import ptd_secded_pkg::*;
(
    input  logic [71:0] code,
    output logic [71:0] fixed,
    output logic [63:0] data,
    output logic        single,
    // verilator lint_off SYMRSVDWORD // the interface names this port double
    output logic        double
    // verilator lint_on SYMRSVDWORD
);

  column_t                      syndrome;
  logic    [ SECDED_DATA_W-1:0] data_flip;
  logic    [SECDED_CHECK_W-1:0] check_flip;

  assign syndrome = code[71:64] ^ check_bits(code[63:0]);

  // error location
  always_comb begin
    for (int j = 0; j < SECDED_DATA_W; j++) begin
      data_flip[j] = (syndrome == DATA_COLUMNS[j]);
    end
    for (int i = 0; i < SECDED_CHECK_W; i++) begin
      check_flip[i] = (syndrome == column_t'(1 << i));
    end
  end

  // the corrected word keeps its own check bits, so it is never re-encoded
  assign fixed  = code ^ {check_flip, data_flip};
  assign data   = fixed[63:0];
  assign single = |data_flip | |check_flip;
  assign double = (syndrome != '0) && !single;

endmodule
