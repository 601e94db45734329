module ptd_scrambler
  import ptd_pkg::*;
#(
    parameter logic [SCRAMBLE_W-1:0] SEED = {SCRAMBLE_W{1'b1}}
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic              advance,
    output logic [LANE_W-1:0] key
);

  logic [SCRAMBLE_W-1:0] state_q;
  logic [SCRAMBLE_W-1:0] state_next;

  always_comb begin
    state_next = state_q;
    key = '0;
    for (int j = 0; j < LANE_W; j++) begin
      key[j] = state_next[22] ^ state_next[17];
      state_next = {state_next[21:0], key[j]};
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
