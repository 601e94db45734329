module ptd_prbs_check
  import ptd_pkg::*;
#(
    parameter int unsigned LOCK_WORDS = 8,
    parameter int unsigned ERR_W = 10
) (
    input  logic                            clk,
    input  ptd_pkg::rst_tree_t              rst_n,
    input  logic                            clear,
    input  logic                            prime,
    input  logic                            check,
    input  logic               [LANE_W-1:0] word,
    output logic               [ ERR_W-1:0] err_count,
    output logic                            locked,
    output logic                            mismatch
);

  localparam int unsigned RUN_W = $clog2(LOCK_WORDS + 1);

  typedef struct packed {
    logic [RUN_W-1:0] run;
    logic [ERR_W-1:0] err_count;
  } check_count_t;

  logic [PRBS_W-1:0] history_q;
  logic [2:0] history_mismatch;
  check_count_t count_q;
  check_count_t count_d;
  logic [2:0] count_mismatch;
  logic [LANE_W+PRBS_W-1:0] stream;
  logic [LANE_W-1:0] bit_error;
  logic error;

  // every bit predicted from the fifteen before it
  always_comb begin
    stream = {word, history_q};
    for (int j = 0; j < LANE_W; j++) begin
      bit_error[j] = stream[PRBS_W+j] ^ stream[j] ^ stream[j+1];
    end
  end

  // a word of all zeros is the lfsr lock-up state and never occurs in the sequence, so a lane stuck at zero
  // counts as failing even though it predicts itself
  assign error = (|bit_error) || (word == '0) || (word == '1);

  ptd_tmr_reg #(
      .WIDTH(PRBS_W)
  ) u_history (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (prime || check),
      .d       (word[LANE_W-1:LANE_W-PRBS_W]),
      .q       (history_q),
      .mismatch(history_mismatch)
  );

  // error count and lock
  always_comb begin
    count_d = count_q;
    if (clear) begin
      count_d = '0;
    end else if (error) begin
      count_d.run = '0;
      if (count_q.err_count != '1) count_d.err_count = count_q.err_count + 1'b1;
    end else if (count_q.run != RUN_W'(LOCK_WORDS)) begin
      count_d.run = count_q.run + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(check_count_t))
  ) u_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (clear || check),
      .d       (count_d),
      .q       (count_q),
      .mismatch(count_mismatch)
  );

  assign err_count = count_q.err_count;
  assign locked = count_q.run == RUN_W'(LOCK_WORDS);
  assign mismatch = (|history_mismatch) || (|count_mismatch);

endmodule
