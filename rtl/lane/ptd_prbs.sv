module ptd_prbs
  import ptd_pkg::*;
#(
    parameter logic [PRBS_W-1:0] SEED = {PRBS_W{1'b1}}
) (
    input  logic                            clk,
    input  ptd_pkg::rst_tree_t              rst_n,
    input  logic                            load,
    input  logic                            advance,
    output logic               [LANE_W-1:0] word,
    output logic                            mismatch
);

  logic [PRBS_W-1:0] state_q;
  logic [PRBS_W-1:0] state_next;
  logic [PRBS_W-1:0] state_d;
  logic [2:0] state_mismatch;

  // sixteen serial steps per word, bit 0 first
  always_comb begin
    state_next = state_q;
    word = '0;
    for (int j = 0; j < LANE_W; j++) begin
      word[j] = state_next[14] ^ state_next[13];
      state_next = {state_next[13:0], word[j]};
    end
  end

  assign state_d = load ? SEED : state_next;

  ptd_tmr_reg #(
      .WIDTH(PRBS_W),
      .RESET(SEED)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (load || advance),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  assign mismatch = |state_mismatch;

endmodule
