module ptd_scrambler
  import ptd_pkg::*;
#(
    parameter logic [SCRAMBLE_W-1:0] SEED = {SCRAMBLE_W{1'b1}}
) (
    input  logic                            clk,
    input  ptd_pkg::rst_tree_t              rst_n,
    input  logic                            load,
    input  logic                            advance,
    output logic               [LANE_W-1:0] key,
    output logic                            mismatch
);

  logic [SCRAMBLE_W-1:0] state_q;
  logic [SCRAMBLE_W-1:0] state_next;
  logic [SCRAMBLE_W-1:0] state_d;
  logic [2:0] state_mismatch;

  always_comb begin
    state_next = state_q;
    key = '0;
    for (int j = 0; j < LANE_W; j++) begin
      key[j] = state_next[22] ^ state_next[17];
      state_next = {state_next[21:0], key[j]};
    end
  end

  assign state_d = load ? SEED : state_next;

  ptd_tmr_reg #(
      .WIDTH(SCRAMBLE_W),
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
