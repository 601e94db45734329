module ptd_crc32 #(
    parameter int unsigned DATA_W = 256
) (
    input  logic [      31:0] crc_in,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc_out
);

  localparam int unsigned IN_W = DATA_W + 32;
  localparam logic [31:0] POLY = 32'hEDB8_8320;

  typedef logic [IN_W-1:0] term_t;
  typedef term_t [31:0] matrix_t;

  // Row i lists the inputs, {data, crc_in}, that XOR into crc_out[i]. It is
  // found by running the bit-serial update on symbolic inputs, so each output
  // is one flat XOR tree of at most IN_W terms.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    term_t   feedback;
    term_t   unit;
    for (int i = 0; i < 32; i++) begin
      unit     = '0;
      unit[i]  = 1'b1;
      state[i] = unit;
    end
    for (int k = 0; k < DATA_W; k++) begin
      unit       = '0;
      unit[32+k] = 1'b1;
      feedback   = state[0] ^ unit;
      for (int i = 0; i < 31; i++) begin
        state[i] = state[i+1] ^ (POLY[i] ? feedback : '0);
      end
      state[31] = POLY[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();

  logic [IN_W-1:0] crc_terms;

  assign crc_terms = {data, crc_in};

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      crc_out[i] = ^(crc_terms & MATRIX[i]);
    end
  end

endmodule
