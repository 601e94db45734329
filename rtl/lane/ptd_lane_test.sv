module ptd_lane_test
  import ptd_pkg::*;
(
    input  logic                            clk,
    input  ptd_pkg::rst_tree_t              rst_n,
    input  logic                            test_en,
    input  logic                            start_open,
    input  logic                            al_locked,
    input  logic               [LANE_W-1:0] al_word,
    input  logic                            al_valid,
    output logic                            test_done,
    output logic                            test_pass,
    output logic                            mismatch
);

  localparam int unsigned WINDOW_W = $clog2(PRBS_WINDOW_WORDS);
  localparam int unsigned ERR_W = $clog2(PRBS_WINDOW_WORDS + 1);
  localparam int unsigned START_GUARD_WORDS = 8;

  typedef enum logic [1:0] {
    TEST_WAIT  = 2'd0,
    TEST_CHECK = 2'd1,
    TEST_DONE  = 2'd2
  } test_state_e;

  typedef struct packed {
    test_state_e         state;
    logic [WINDOW_W-1:0] words;
    logic                seen_lock;
  } test_reg_t;

  localparam test_reg_t TEST_RESET = '{state: TEST_WAIT, words: '0, seen_lock: 1'b0};

  test_reg_t st_q;
  test_reg_t st_d;
  logic [2:0] st_mismatch;
  logic check_mismatch;
  logic prime;
  logic false_start;
  logic check;
  logic [ERR_W-1:0] err_count;
  logic prbs_locked;

  assign prime = st_q.state == TEST_WAIT && al_valid && al_locked && start_open && al_word != ALIGN_WORD;
  assign check = st_q.state == TEST_CHECK && al_valid;

  // a bit error in the align stream looks like the first prbs word, so an align word soon after it cancels the start
  assign false_start = check && st_q.words < WINDOW_W'(START_GUARD_WORDS) && al_word == ALIGN_WORD;

  always_comb begin
    st_d = st_q;
    if (!test_en) begin
      st_d = TEST_RESET;
    end else begin
      unique case (st_q.state)
        TEST_WAIT: begin
          if (prime) st_d.state = TEST_CHECK;
          else if (!start_open) st_d.state = TEST_DONE;
        end
        TEST_CHECK: begin
          if (false_start) begin
            st_d.state = TEST_WAIT;
            st_d.words = '0;
          end else if (check) begin
            st_d.words = st_q.words + 1'b1;
            if (st_q.words == '1) st_d.state = TEST_DONE;
          end
        end
        default: ;
      endcase
      if (false_start) st_d.seen_lock = 1'b0;
      else if (prbs_locked) st_d.seen_lock = 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(test_reg_t)),
      .RESET(TEST_RESET)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (st_d),
      .q       (st_q),
      .mismatch(st_mismatch)
  );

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
      .locked   (prbs_locked),
      .mismatch (check_mismatch)
  );

  assign test_done = st_q.state == TEST_DONE;
  assign test_pass = test_done && al_locked && st_q.seen_lock && err_count <= ERR_W'(PRBS_ERR_MAX);

  assign mismatch  = (|st_mismatch) || check_mismatch;

endmodule
