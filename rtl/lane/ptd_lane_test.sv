module ptd_lane_test
  import ptd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              test_en,
    input  logic              start_open,
    input  logic              al_locked,
    input  logic [LANE_W-1:0] al_word,
    input  logic              al_valid,
    output logic              test_done,
    output logic              test_pass
);

  localparam int unsigned WINDOW_W = $clog2(PRBS_WINDOW_WORDS);
  localparam int unsigned ERR_W = $clog2(PRBS_WINDOW_WORDS + 1);
  localparam int unsigned START_GUARD_WORDS = 8;

  typedef enum logic [1:0] {
    TEST_WAIT  = 2'd0,
    TEST_CHECK = 2'd1,
    TEST_DONE  = 2'd2
  } test_state_e;

  test_state_e state_q;
  logic [WINDOW_W-1:0] words_q;
  logic seen_lock_q;
  logic prime;
  logic false_start;
  logic check;
  logic [ERR_W-1:0] err_count;
  logic prbs_locked;

  assign prime = state_q == TEST_WAIT && al_valid && al_locked && start_open && al_word != ALIGN_WORD;
  assign check = state_q == TEST_CHECK && al_valid;

  // a bit error in the align stream looks like the first prbs word, so an align word soon after it cancels the start
  assign false_start = check && words_q < WINDOW_W'(START_GUARD_WORDS) && al_word == ALIGN_WORD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TEST_WAIT;
      words_q <= '0;
      seen_lock_q <= 1'b0;
    end else if (!test_en) begin
      state_q <= TEST_WAIT;
      words_q <= '0;
      seen_lock_q <= 1'b0;
    end else begin
      unique case (state_q)
        TEST_WAIT: begin
          if (prime) state_q <= TEST_CHECK;
          else if (!start_open) state_q <= TEST_DONE;
        end
        TEST_CHECK: begin
          if (false_start) begin
            state_q <= TEST_WAIT;
            words_q <= '0;
          end else if (check) begin
            words_q <= words_q + 1'b1;
            if (words_q == '1) state_q <= TEST_DONE;
          end
        end
        default: ;
      endcase
      if (false_start) seen_lock_q <= 1'b0;
      else if (prbs_locked) seen_lock_q <= 1'b1;
    end
  end

  ptd_prbs_check #(
      .ERR_W(ERR_W)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!test_en || prime || false_start),
      .prime    (prime),
      .check    (check),
      .word     (al_word),
      .err_count(err_count),
      .locked   (prbs_locked)
  );

  assign test_done = state_q == TEST_DONE;
  assign test_pass = test_done && al_locked && seen_lock_q && err_count <= ERR_W'(PRBS_ERR_MAX);

endmodule
