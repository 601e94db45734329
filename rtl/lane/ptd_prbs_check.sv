module ptd_prbs_check
  import ptd_pkg::*;
#(
    parameter int unsigned LOCK_WORDS = 8,
    parameter int unsigned ERR_W = 10
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              prime,
    input  logic              check,
    input  logic [LANE_W-1:0] word,
    output logic [ ERR_W-1:0] err_count,
    output logic              locked
);

  localparam int unsigned RUN_W = $clog2(LOCK_WORDS + 1);

  logic [PRBS_W-1:0] history_q;
  logic [RUN_W-1:0] run_q;
  logic [ERR_W-1:0] err_count_q;
  logic [LANE_W+PRBS_W-1:0] stream;
  logic [LANE_W-1:0] mismatch;
  logic error;

  // every bit predicted from the fifteen before it
  always_comb begin
    stream = {word, history_q};
    for (int j = 0; j < LANE_W; j++) begin
      mismatch[j] = stream[PRBS_W+j] ^ stream[j] ^ stream[j+1];
    end
  end

  // a word of all zeros is the lfsr lock-up state and never occurs in the sequence, so a lane stuck at zero
  // counts as failing even though it predicts itself
  assign error = (|mismatch) || (word == '0) || (word == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (prime || check) begin
      history_q <= word[LANE_W-1:LANE_W-PRBS_W];
    end
  end

  // error count and lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_q <= '0;
      run_q <= '0;
    end else if (clear) begin
      err_count_q <= '0;
      run_q <= '0;
    end else if (check) begin
      if (error) begin
        run_q <= '0;
        if (err_count_q != '1) err_count_q <= err_count_q + 1'b1;
      end else if (run_q != RUN_W'(LOCK_WORDS)) begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  assign err_count = err_count_q;
  assign locked = run_q == RUN_W'(LOCK_WORDS);

endmodule
