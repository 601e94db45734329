module ptd_prbs
  import ptd_pkg::*;
#(
    parameter logic [PRBS_W-1:0] SEED = {PRBS_W{1'b1}}
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic              advance,
    output logic [LANE_W-1:0] word
);

  logic [PRBS_W-1:0] state_q;
  logic [PRBS_W-1:0] state_next;

  // sixteen serial steps per word, bit 0 first
  always_comb begin
    state_next = state_q;
    word = '0;
    for (int j = 0; j < LANE_W; j++) begin
      word[j] = state_next[14] ^ state_next[13];
      state_next = {state_next[13:0], word[j]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEED;
    end else if (load) begin
      state_q <= SEED;
    end else if (advance) begin
      state_q <= state_next;
    end
  end

endmodule
