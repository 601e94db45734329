`include "tb_upset.svh"

module tb_link;
  import ptd_pkg::*;
  import ptd_link_fsm_pkg::*;

  localparam int unsigned TRAIN_BUDGET = 8000;
  localparam int unsigned WIRE_DELAY = 3;
  localparam int unsigned LATE_WIRE_DELAY = 150;
  localparam logic [PHY_LANES-1:0] ALL_LANES = '1;

  // cause codes of the interface specification, kept apart from the design's package
  localparam logic [3:0] EXPECT_WATCHDOG = 4'd1;
  localparam logic [3:0] EXPECT_REGISTER = 4'd2;
  localparam logic [3:0] EXPECT_UNCORRECTABLE = 4'd3;
  localparam logic [3:0] EXPECT_LINK_FAILED = 4'd4;

  // clocks, die b runs at the same rate with another phase
  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;

  always #5 clk_a = !clk_a;
  initial begin
    #3;
    forever #5 clk_b = !clk_b;
  end

  // test knobs
  logic [PHY_LANES-1:0] mask_a = ALL_LANES;
  logic [PHY_LANES-1:0] mask_b = ALL_LANES;
  logic block_a = 1'b0;
  logic block_b = 1'b0;
  logic enable_a = 1'b1;
  logic outstanding_a = 1'b0;
  logic retrain_a = 1'b0;
  logic loss_a = 1'b0;
  int corrupt_ab_msg = -1;
  int corrupt_ba_msg = -1;
  int corrupt_ab_request = -1;
  int corrupt_ba_request = -1;
  int corrupt_ab_answer = -1;
  int corrupt_ba_answer = -1;
  int unsigned corrupt_bit = 20;
  int unsigned ab_extra_delay = 0;
  int unsigned ba_extra_delay = 0;

  typedef struct {
    lane_tx_mode_e        fsm_lt_mode;
    lane_tx_mode_e        lt_fsm_mode;
    logic [PHY_LANES-1:0] fsm_lt_lane_mask;
    lane_rx_mode_e        fsm_lr_mode;
    logic [PHY_LANES-1:0] fsm_lr_lane_mask;
    logic                 test_done;
    logic [PHY_LANES-1:0] good_mask;
    logic                 deskew_done;
    logic                 good_flit;
    logic                 data_en;
    logic                 resume;
    logic                 accept_en;
    logic                 cut;
    logic                 link_up;
    logic                 failed;
    link_state_e          state;
    logic                 session;
    logic [PHY_LANES-1:0] tx_mask;
    logic [PHY_LANES-1:0] rx_mask;
    logic [ATTEMPT_W-1:0] attempt;
    logic                 ev_retrain;
    logic                 ev_lane_repair;
    logic                 ev_train_attempt;
    logic [2:0]           ev_mismatch;
    logic                 ev_sb_error;
    logic                 ev_loss;
    logic                 ev_link_failed;
    logic                 ev_link_up;
  } die_view_t;

  // sideband pins
  logic a_sb_tx_clk;
  logic a_sb_tx_data;
  logic b_sb_tx_clk;
  logic b_sb_tx_data;
  logic a_sb_rx_clk;
  logic a_sb_rx_data;
  logic b_sb_rx_clk;
  logic b_sb_rx_data;

  // die a
  logic a_req_valid, a_ans_valid, a_rx_valid, a_crc_error;
  sb_msg_t a_req_msg, a_ans_msg, a_rx_msg;
  lane_tx_mode_e a_fsm_lt_mode, a_lt_fsm_mode;
  lane_rx_mode_e a_fsm_lr_mode;
  logic [PHY_LANES-1:0] a_fsm_lt_lane_mask, a_fsm_lr_lane_mask, a_good_mask;
  logic a_test_done, a_deskew_done, a_good_flit;
  logic a_data_en, a_resume, a_accept_en, a_cut, a_rx_restart, a_link_up, a_failed;
  link_state_e a_state;
  logic a_session;
  logic [PHY_LANES-1:0] a_tx_mask, a_rx_mask;
  logic [ATTEMPT_W-1:0] a_attempt;
  logic a_ev_retrain, a_ev_repair, a_ev_attempt, a_ev_sb_error, a_ev_loss, a_ev_failed;
  logic a_ev_link_up;
  logic [2:0] a_ev_mismatch;

  // die b
  logic b_req_valid, b_ans_valid, b_rx_valid, b_crc_error;
  sb_msg_t b_req_msg, b_ans_msg, b_rx_msg;
  lane_tx_mode_e b_fsm_lt_mode, b_lt_fsm_mode;
  lane_rx_mode_e b_fsm_lr_mode;
  logic [PHY_LANES-1:0] b_fsm_lt_lane_mask, b_fsm_lr_lane_mask, b_good_mask;
  logic b_test_done, b_deskew_done, b_good_flit;
  logic b_data_en, b_resume, b_accept_en, b_cut, b_rx_restart, b_link_up, b_failed;
  link_state_e b_state;
  logic b_session;
  logic [PHY_LANES-1:0] b_tx_mask, b_rx_mask;
  logic [ATTEMPT_W-1:0] b_attempt;
  logic b_ev_retrain, b_ev_repair, b_ev_attempt, b_ev_sb_error, b_ev_loss, b_ev_failed;
  logic b_ev_link_up;
  logic [2:0] b_ev_mismatch;

  // shadow of die a, never upset
  lane_tx_mode_e s_fsm_lt_mode;
  lane_rx_mode_e s_fsm_lr_mode;
  logic [PHY_LANES-1:0] s_fsm_lt_lane_mask, s_fsm_lr_lane_mask;
  logic s_req_valid, s_ans_valid;
  sb_msg_t s_req_msg, s_ans_msg;
  logic s_data_en, s_resume, s_accept_en, s_cut, s_rx_restart, s_link_up, s_failed;
  link_state_e s_state;
  logic s_session;
  logic [PHY_LANES-1:0] s_tx_mask, s_rx_mask;
  logic [ATTEMPT_W-1:0] s_attempt;
  logic s_ev_retrain, s_ev_repair, s_ev_attempt, s_ev_sb_error, s_ev_loss, s_ev_failed;
  logic s_ev_link_up;
  logic [2:0] s_ev_mismatch;

  // sideband engines' upset flags, and a lockstep engine of die a
  logic a_sb_mismatch;
  logic b_sb_mismatch;
  logic s_sb_tx_clk;
  logic s_sb_tx_data;
  logic s_sb_rx_valid;
  sb_msg_t s_sb_rx_msg;
  logic s_sb_crc_error;
  logic s_sb_mismatch;

  // voted_n of each die's engine can be pulsed alone, its shadow keeps a clean reset
  logic voted_pulse_a = 1'b0;
  logic voted_pulse_b = 1'b0;
  rst_tree_t sb_rst_a;
  rst_tree_t sb_rst_b;

  assign sb_rst_a.copy_n  = {3{rst_a_n}};
  assign sb_rst_a.voted_n = rst_a_n && !voted_pulse_a;
  assign sb_rst_b.copy_n  = {3{rst_b_n}};
  assign sb_rst_b.voted_n = rst_b_n && !voted_pulse_b;

  ptd_sb_engine u_sb_a (
      .clk            (clk_a),
      .rst_n          (sb_rst_a),
      .sb_tx_clk      (a_sb_tx_clk),
      .sb_tx_data     (a_sb_tx_data),
      .sb_rx_clk      (a_sb_rx_clk),
      .sb_rx_data     (a_sb_rx_data),
      .lf_sb_req_valid(a_req_valid),
      .lf_sb_req_msg  (a_req_msg),
      .lf_sb_ans_valid(a_ans_valid),
      .lf_sb_ans_msg  (a_ans_msg),
      .sb_lf_rx_valid (a_rx_valid),
      .sb_lf_rx_msg   (a_rx_msg),
      .sb_lf_crc_error(a_crc_error),
      .sb_reg_mismatch(a_sb_mismatch)
  );

  ptd_sb_engine u_sb_shadow (
      .clk            (clk_a),
      .rst_n          ({4{rst_a_n}}),
      .sb_tx_clk      (s_sb_tx_clk),
      .sb_tx_data     (s_sb_tx_data),
      .sb_rx_clk      (a_sb_rx_clk),
      .sb_rx_data     (a_sb_rx_data),
      .lf_sb_req_valid(a_req_valid),
      .lf_sb_req_msg  (a_req_msg),
      .lf_sb_ans_valid(a_ans_valid),
      .lf_sb_ans_msg  (a_ans_msg),
      .sb_lf_rx_valid (s_sb_rx_valid),
      .sb_lf_rx_msg   (s_sb_rx_msg),
      .sb_lf_crc_error(s_sb_crc_error),
      .sb_reg_mismatch(s_sb_mismatch)
  );

  ptd_link_fsm u_fsm_a (
      .clk                  (clk_a),
      .rst_n                ({4{rst_a_n}}),
      .fsm_lt_mode          (a_fsm_lt_mode),
      .fsm_lt_lane_mask     (a_fsm_lt_lane_mask),
      .lt_fsm_mode          (a_lt_fsm_mode),
      .fsm_lr_mode          (a_fsm_lr_mode),
      .fsm_lr_lane_mask     (a_fsm_lr_lane_mask),
      .lr_fsm_test_done     (a_test_done),
      .lr_fsm_good_mask     (a_good_mask),
      .lr_fsm_deskew_done   (a_deskew_done),
      .rr_fsm_good_flit     (a_good_flit),
      .rr_fsm_crc_error     (1'b0),
      .rt_fsm_outstanding   (outstanding_a),
      .rt_fsm_ack_advance   (1'b0),
      .rt_fsm_loss          (loss_a),
      .fsm_rt_data_en       (a_data_en),
      .fsm_rt_resume        (a_resume),
      .fsm_rr_accept_en     (a_accept_en),
      .fsm_cut              (a_cut),
      .fsm_rx_restart       (a_rx_restart),
      .fsm_link_up          (a_link_up),
      .fsm_failed           (a_failed),
      .lf_sb_req_valid      (a_req_valid),
      .lf_sb_req_msg        (a_req_msg),
      .lf_sb_ans_valid      (a_ans_valid),
      .lf_sb_ans_msg        (a_ans_msg),
      .sb_lf_rx_valid       (a_rx_valid),
      .sb_lf_rx_msg         (a_rx_msg),
      .sb_lf_crc_error      (a_crc_error),
      .reg_enable           (enable_a),
      .reg_retrain          (retrain_a),
      .reg_watchdog         (TIMER_W'(WATCHDOG_DEFAULT)),
      .fsm_reg_state        (a_state),
      .fsm_reg_session      (a_session),
      .fsm_reg_tx_mask      (a_tx_mask),
      .fsm_reg_rx_mask      (a_rx_mask),
      .fsm_reg_attempt      (a_attempt),
      .fsm_reg_retrain      (a_ev_retrain),
      .fsm_reg_lane_repair  (a_ev_repair),
      .fsm_reg_train_attempt(a_ev_attempt),
      .fsm_reg_tmr_mismatch (a_ev_mismatch),
      .fsm_reg_sb_error     (a_ev_sb_error),
      .fsm_reg_loss         (a_ev_loss),
      .fsm_reg_link_failed  (a_ev_failed),
      .fsm_reg_link_up      (a_ev_link_up)
  );

  ptd_link_fsm u_fsm_shadow (
      .clk                  (clk_a),
      .rst_n                ({4{rst_a_n}}),
      .fsm_lt_mode          (s_fsm_lt_mode),
      .fsm_lt_lane_mask     (s_fsm_lt_lane_mask),
      .lt_fsm_mode          (a_lt_fsm_mode),
      .fsm_lr_mode          (s_fsm_lr_mode),
      .fsm_lr_lane_mask     (s_fsm_lr_lane_mask),
      .lr_fsm_test_done     (a_test_done),
      .lr_fsm_good_mask     (a_good_mask),
      .lr_fsm_deskew_done   (a_deskew_done),
      .rr_fsm_good_flit     (a_good_flit),
      .rr_fsm_crc_error     (1'b0),
      .rt_fsm_outstanding   (outstanding_a),
      .rt_fsm_ack_advance   (1'b0),
      .rt_fsm_loss          (loss_a),
      .fsm_rt_data_en       (s_data_en),
      .fsm_rt_resume        (s_resume),
      .fsm_rr_accept_en     (s_accept_en),
      .fsm_cut              (s_cut),
      .fsm_rx_restart       (s_rx_restart),
      .fsm_link_up          (s_link_up),
      .fsm_failed           (s_failed),
      .lf_sb_req_valid      (s_req_valid),
      .lf_sb_req_msg        (s_req_msg),
      .lf_sb_ans_valid      (s_ans_valid),
      .lf_sb_ans_msg        (s_ans_msg),
      .sb_lf_rx_valid       (a_rx_valid),
      .sb_lf_rx_msg         (a_rx_msg),
      .sb_lf_crc_error      (a_crc_error),
      .reg_enable           (enable_a),
      .reg_retrain          (retrain_a),
      .reg_watchdog         (TIMER_W'(WATCHDOG_DEFAULT)),
      .fsm_reg_state        (s_state),
      .fsm_reg_session      (s_session),
      .fsm_reg_tx_mask      (s_tx_mask),
      .fsm_reg_rx_mask      (s_rx_mask),
      .fsm_reg_attempt      (s_attempt),
      .fsm_reg_retrain      (s_ev_retrain),
      .fsm_reg_lane_repair  (s_ev_repair),
      .fsm_reg_train_attempt(s_ev_attempt),
      .fsm_reg_tmr_mismatch (s_ev_mismatch),
      .fsm_reg_sb_error     (s_ev_sb_error),
      .fsm_reg_loss         (s_ev_loss),
      .fsm_reg_link_failed  (s_ev_failed),
      .fsm_reg_link_up      (s_ev_link_up)
  );

  link_lane_model u_lanes_a (
      .clk               (clk_a),
      .rst_n             (rst_a_n),
      .fsm_lt_mode       (a_fsm_lt_mode),
      .lt_fsm_mode       (a_lt_fsm_mode),
      .fsm_lr_mode       (a_fsm_lr_mode),
      .peer_tx_mode      (b_lt_fsm_mode),
      .good_mask         (mask_a),
      .block_flits       (block_a),
      .lr_fsm_test_done  (a_test_done),
      .lr_fsm_good_mask  (a_good_mask),
      .lr_fsm_deskew_done(a_deskew_done),
      .rr_fsm_good_flit  (a_good_flit)
  );

  ptd_sb_engine u_sb_b (
      .clk            (clk_b),
      .rst_n          (sb_rst_b),
      .sb_tx_clk      (b_sb_tx_clk),
      .sb_tx_data     (b_sb_tx_data),
      .sb_rx_clk      (b_sb_rx_clk),
      .sb_rx_data     (b_sb_rx_data),
      .lf_sb_req_valid(b_req_valid),
      .lf_sb_req_msg  (b_req_msg),
      .lf_sb_ans_valid(b_ans_valid),
      .lf_sb_ans_msg  (b_ans_msg),
      .sb_lf_rx_valid (b_rx_valid),
      .sb_lf_rx_msg   (b_rx_msg),
      .sb_lf_crc_error(b_crc_error),
      .sb_reg_mismatch(b_sb_mismatch)
  );

  ptd_link_fsm u_fsm_b (
      .clk                  (clk_b),
      .rst_n                ({4{rst_b_n}}),
      .fsm_lt_mode          (b_fsm_lt_mode),
      .fsm_lt_lane_mask     (b_fsm_lt_lane_mask),
      .lt_fsm_mode          (b_lt_fsm_mode),
      .fsm_lr_mode          (b_fsm_lr_mode),
      .fsm_lr_lane_mask     (b_fsm_lr_lane_mask),
      .lr_fsm_test_done     (b_test_done),
      .lr_fsm_good_mask     (b_good_mask),
      .lr_fsm_deskew_done   (b_deskew_done),
      .rr_fsm_good_flit     (b_good_flit),
      .rr_fsm_crc_error     (1'b0),
      .rt_fsm_outstanding   (1'b0),
      .rt_fsm_ack_advance   (1'b0),
      .rt_fsm_loss          (1'b0),
      .fsm_rt_data_en       (b_data_en),
      .fsm_rt_resume        (b_resume),
      .fsm_rr_accept_en     (b_accept_en),
      .fsm_cut              (b_cut),
      .fsm_rx_restart       (b_rx_restart),
      .fsm_link_up          (b_link_up),
      .fsm_failed           (b_failed),
      .lf_sb_req_valid      (b_req_valid),
      .lf_sb_req_msg        (b_req_msg),
      .lf_sb_ans_valid      (b_ans_valid),
      .lf_sb_ans_msg        (b_ans_msg),
      .sb_lf_rx_valid       (b_rx_valid),
      .sb_lf_rx_msg         (b_rx_msg),
      .sb_lf_crc_error      (b_crc_error),
      .reg_enable           (1'b1),
      .reg_retrain          (1'b0),
      .reg_watchdog         (TIMER_W'(WATCHDOG_DEFAULT)),
      .fsm_reg_state        (b_state),
      .fsm_reg_session      (b_session),
      .fsm_reg_tx_mask      (b_tx_mask),
      .fsm_reg_rx_mask      (b_rx_mask),
      .fsm_reg_attempt      (b_attempt),
      .fsm_reg_retrain      (b_ev_retrain),
      .fsm_reg_lane_repair  (b_ev_repair),
      .fsm_reg_train_attempt(b_ev_attempt),
      .fsm_reg_tmr_mismatch (b_ev_mismatch),
      .fsm_reg_sb_error     (b_ev_sb_error),
      .fsm_reg_loss         (b_ev_loss),
      .fsm_reg_link_failed  (b_ev_failed),
      .fsm_reg_link_up      (b_ev_link_up)
  );

  link_lane_model u_lanes_b (
      .clk               (clk_b),
      .rst_n             (rst_b_n),
      .fsm_lt_mode       (b_fsm_lt_mode),
      .lt_fsm_mode       (b_lt_fsm_mode),
      .fsm_lr_mode       (b_fsm_lr_mode),
      .peer_tx_mode      (a_lt_fsm_mode),
      .good_mask         (mask_b),
      .block_flits       (block_b),
      .lr_fsm_test_done  (b_test_done),
      .lr_fsm_good_mask  (b_good_mask),
      .lr_fsm_deskew_done(b_deskew_done),
      .rr_fsm_good_flit  (b_good_flit)
  );

  // sideband wires, crossed, with a few cycles of delay and an optional bit flip
  int ab_msg_count, ba_msg_count, ab_flips, ba_flips;

  link_sb_wire #(
      .DELAY(WIRE_DELAY)
  ) u_wire_ab (
      .clk            (clk_a),
      .rst_n          (rst_a_n),
      .pin_clk        (a_sb_tx_clk),
      .pin_data       (a_sb_tx_data),
      .corrupt_msg    (corrupt_ab_msg),
      .corrupt_request(corrupt_ab_request),
      .corrupt_answer (corrupt_ab_answer),
      .corrupt_bit    (corrupt_bit),
      .extra_delay    (ab_extra_delay),
      .wire_clk       (b_sb_rx_clk),
      .wire_data      (b_sb_rx_data),
      .msg_count      (ab_msg_count),
      .flips          (ab_flips)
  );

  link_sb_wire #(
      .DELAY(WIRE_DELAY)
  ) u_wire_ba (
      .clk            (clk_b),
      .rst_n          (rst_b_n),
      .pin_clk        (b_sb_tx_clk),
      .pin_data       (b_sb_tx_data),
      .corrupt_msg    (corrupt_ba_msg),
      .corrupt_request(corrupt_ba_request),
      .corrupt_answer (corrupt_ba_answer),
      .corrupt_bit    (corrupt_bit),
      .extra_delay    (ba_extra_delay),
      .wire_clk       (a_sb_rx_clk),
      .wire_data      (a_sb_rx_data),
      .msg_count      (ba_msg_count),
      .flips          (ba_flips)
  );

  // messages on each wire against what the far engine delivers
  logic monitor_en = 1'b0;
  int unsigned ab_bits, ab_sent, ab_bad_crc, ab_delivered, ab_dropped, ab_corrupt;
  int unsigned ba_bits, ba_sent, ba_bad_crc, ba_delivered, ba_dropped, ba_corrupt;

  link_sb_monitor u_monitor_ab (
      .enable      (monitor_en),
      .tx_clk      (clk_a),
      .tx_rst_n    (rst_a_n),
      .pin_clk     (a_sb_tx_clk),
      .pin_data    (a_sb_tx_data),
      .rx_clk      (clk_b),
      .rx_rst_n    (rst_b_n),
      .rx_valid    (b_rx_valid),
      .rx_msg      (b_rx_msg),
      .rx_crc_error(b_crc_error),
      .last_sent   (),
      .bits        (ab_bits),
      .sent        (ab_sent),
      .bad_crc_sent(ab_bad_crc),
      .delivered   (ab_delivered),
      .dropped     (ab_dropped),
      .corrupt     (ab_corrupt)
  );

  link_sb_monitor u_monitor_ba (
      .enable      (monitor_en),
      .tx_clk      (clk_b),
      .tx_rst_n    (rst_b_n),
      .pin_clk     (b_sb_tx_clk),
      .pin_data    (b_sb_tx_data),
      .rx_clk      (clk_a),
      .rx_rst_n    (rst_a_n),
      .rx_valid    (a_rx_valid),
      .rx_msg      (a_rx_msg),
      .rx_crc_error(a_crc_error),
      .last_sent   (),
      .bits        (ba_bits),
      .sent        (ba_sent),
      .bad_crc_sent(ba_bad_crc),
      .delivered   (ba_delivered),
      .dropped     (ba_dropped),
      .corrupt     (ba_corrupt)
  );

  // event counts
  int unsigned cycle_a = 0;
  int unsigned n_cut_a, n_cut_b, n_up_a, n_up_b, n_resume_a, n_resume_b;
  int unsigned n_sberr_a, n_sberr_b, n_attempt_a, n_attempt_b, n_failed_a, n_failed_b;
  int unsigned n_repair_a, n_repair_b, n_retrain_a, n_retrain_b;
  int unsigned n_link_up_request_a;
  int unsigned n_mismatch[3];
  int unsigned n_sb_mismatch_a;
  int unsigned n_sb_mismatch_b;
  int unsigned n_crc_error_a;
  int unsigned n_crc_error_b;
  int unsigned n_retrain_from_a, n_retrain_from_b, n_loss_from_a, n_loss_from_b;
  logic [3:0] retrain_cause_from_a, retrain_cause_from_b, loss_cause_from_a, loss_cause_from_b;
  logic session_prev_a, session_prev_b;
  logic failed_in_session_a, failed_in_session_b;
  int unsigned n_late_loss_answer_a, n_late_loss_answer_b;
  int unsigned n_late_loss_counted_a, n_late_loss_counted_b;
  int unsigned sberr_at_late_loss_a, sberr_at_late_loss_b;
  int unsigned n_failed_rx_counted_a, n_failed_rx_counted_b;
  int unsigned n_failed_sberr_a, n_failed_sberr_b;
  logic late_loss_answer_a = 1'b0;
  logic late_loss_answer_b = 1'b0;
  logic failed_rx_a = 1'b0;
  logic failed_rx_b = 1'b0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic clear_counts();
    n_cut_a = 0;
    n_cut_b = 0;
    n_up_a = 0;
    n_up_b = 0;
    n_resume_a = 0;
    n_resume_b = 0;
    n_sberr_a = 0;
    n_sberr_b = 0;
    n_attempt_a = 0;
    n_attempt_b = 0;
    n_failed_a = 0;
    n_failed_b = 0;
    n_repair_a = 0;
    n_repair_b = 0;
    n_retrain_a = 0;
    n_retrain_b = 0;
    n_link_up_request_a = 0;
    n_mismatch = '{0, 0, 0};
    n_sb_mismatch_a = 0;
    n_sb_mismatch_b = 0;
    n_crc_error_a = 0;
    n_crc_error_b = 0;
    n_retrain_from_a = 0;
    n_retrain_from_b = 0;
    n_loss_from_a = 0;
    n_loss_from_b = 0;
    retrain_cause_from_a = '0;
    retrain_cause_from_b = '0;
    loss_cause_from_a = '0;
    loss_cause_from_b = '0;
    failed_in_session_a = 1'b0;
    failed_in_session_b = 1'b0;
    n_late_loss_answer_a = 0;
    n_late_loss_answer_b = 0;
    n_late_loss_counted_a = 0;
    n_late_loss_counted_b = 0;
    sberr_at_late_loss_a = 0;
    sberr_at_late_loss_b = 0;
    n_failed_rx_counted_a = 0;
    n_failed_rx_counted_b = 0;
    n_failed_sberr_a = 0;
    n_failed_sberr_b = 0;
  endtask

  // messages that the rule table of the failed state drops and counts: a crc error, a step request
  // and an answer that is neither of the own request nor of a LOSS
  function automatic logic failed_counts(input logic rx_valid, input sb_msg_t rx_msg,
                                         input logic crc_error, input logic req_valid,
                                         input sb_msg_t req_msg);
    if (crc_error) return 1'b1;
    if (!rx_valid) return 1'b0;
    if (!rx_msg.answer) return !(rx_msg.mtype inside {SB_HELLO, SB_RETRAIN, SB_LOSS});
    return !(req_valid && rx_msg.mtype == req_msg.mtype) && rx_msg.mtype != SB_LOSS;
  endfunction

  initial clear_counts();

  always @(posedge clk_a) begin
    cycle_a++;
    if (rst_a_n) begin
      n_cut_a += a_cut;
      n_up_a += a_ev_link_up;
      n_resume_a += a_resume;
      n_sberr_a += a_ev_sb_error;
      n_attempt_a += a_ev_attempt;
      n_failed_a += a_ev_failed;
      n_repair_a += a_ev_repair;
      n_retrain_a += a_ev_retrain;
      n_link_up_request_a += a_rx_valid && !a_rx_msg.answer && a_rx_msg.mtype == SB_LINK_UP;
      for (int k = 0; k < 3; k++) n_mismatch[k] += a_ev_mismatch[k];
      n_sb_mismatch_a += a_sb_mismatch;
      n_crc_error_a += a_crc_error;

      // notices of die b as delivered to die a
      if (a_rx_valid && !a_rx_msg.answer && a_rx_msg.mtype == SB_RETRAIN) begin
        n_retrain_from_b++;
        retrain_cause_from_b = a_rx_msg.cause;
      end
      if (a_rx_valid && !a_rx_msg.answer && a_rx_msg.mtype == SB_LOSS) begin
        n_loss_from_b++;
        loss_cause_from_b = a_rx_msg.cause;
      end
      if (a_ev_failed) failed_in_session_a = session_prev_a;
      session_prev_a = a_session;

      // messages received in FAILED, the sideband error pulse follows a cycle later
      if (failed_rx_a && a_ev_sb_error) n_failed_sberr_a++;
      failed_rx_a = a_state == LINK_FAILED && (a_rx_valid || a_crc_error);
      if (a_state == LINK_FAILED) begin
        n_failed_rx_counted_a +=
            failed_counts(a_rx_valid, a_rx_msg, a_crc_error, a_req_valid, a_req_msg);
      end

      // a LOSS answer in FAILED with no LOSS request pending answers a repeat
      if (late_loss_answer_a && a_ev_sb_error) n_late_loss_counted_a++;
      late_loss_answer_a = a_rx_valid && a_rx_msg.answer && a_rx_msg.mtype == SB_LOSS &&
          a_state == LINK_FAILED && !(a_req_valid && a_req_msg.mtype == SB_LOSS);
      if (late_loss_answer_a && n_late_loss_answer_a == 0) sberr_at_late_loss_a = n_sberr_a;
      if (late_loss_answer_a) n_late_loss_answer_a++;
    end
  end

  always @(posedge clk_b) begin
    if (rst_b_n) begin
      n_cut_b += b_cut;
      n_up_b += b_ev_link_up;
      n_resume_b += b_resume;
      n_sberr_b += b_ev_sb_error;
      n_attempt_b += b_ev_attempt;
      n_failed_b += b_ev_failed;
      n_repair_b += b_ev_repair;
      n_retrain_b += b_ev_retrain;
      n_sb_mismatch_b += b_sb_mismatch;
      n_crc_error_b += b_crc_error;

      // notices of die a as delivered to die b
      if (b_rx_valid && !b_rx_msg.answer && b_rx_msg.mtype == SB_RETRAIN) begin
        n_retrain_from_a++;
        retrain_cause_from_a = b_rx_msg.cause;
      end
      if (b_rx_valid && !b_rx_msg.answer && b_rx_msg.mtype == SB_LOSS) begin
        n_loss_from_a++;
        loss_cause_from_a = b_rx_msg.cause;
      end
      if (b_ev_failed) failed_in_session_b = session_prev_b;
      session_prev_b = b_session;

      // messages received in FAILED, the sideband error pulse follows a cycle later
      if (failed_rx_b && b_ev_sb_error) n_failed_sberr_b++;
      failed_rx_b = b_state == LINK_FAILED && (b_rx_valid || b_crc_error);
      if (b_state == LINK_FAILED) begin
        n_failed_rx_counted_b +=
            failed_counts(b_rx_valid, b_rx_msg, b_crc_error, b_req_valid, b_req_msg);
      end

      // a LOSS answer in FAILED with no LOSS request pending answers a repeat
      if (late_loss_answer_b && b_ev_sb_error) n_late_loss_counted_b++;
      late_loss_answer_b = b_rx_valid && b_rx_msg.answer && b_rx_msg.mtype == SB_LOSS &&
          b_state == LINK_FAILED && !(b_req_valid && b_req_msg.mtype == SB_LOSS);
      if (late_loss_answer_b && n_late_loss_answer_b == 0) sberr_at_late_loss_b = n_sberr_b;
      if (late_loss_answer_b) n_late_loss_answer_b++;
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("Error: check failed: %s", what);
    end
  endtask

  // the shadow copy must agree with die a every cycle, upsets or not
  always @(negedge clk_a) begin
    if (rst_a_n) begin
      checks++;
      if (u_fsm_a.voted_q != u_fsm_shadow.voted_q ||
          {a_fsm_lt_mode, a_fsm_lr_mode, a_fsm_lt_lane_mask, a_fsm_lr_lane_mask, a_req_valid,
           a_req_msg, a_ans_valid, a_ans_msg, a_data_en, a_resume, a_accept_en, a_cut, a_rx_restart,
           a_link_up,
           a_failed, a_state, a_session, a_tx_mask, a_rx_mask, a_attempt, a_ev_retrain,
           a_ev_repair, a_ev_attempt, a_ev_sb_error, a_ev_loss, a_ev_failed, a_ev_link_up} !==
          {s_fsm_lt_mode, s_fsm_lr_mode, s_fsm_lt_lane_mask, s_fsm_lr_lane_mask, s_req_valid,
           s_req_msg, s_ans_valid, s_ans_msg, s_data_en, s_resume, s_accept_en, s_cut, s_rx_restart,
           s_link_up,
           s_failed, s_state, s_session, s_tx_mask, s_rx_mask, s_attempt, s_ev_retrain,
           s_ev_repair, s_ev_attempt, s_ev_sb_error, s_ev_loss, s_ev_failed, s_ev_link_up}) begin
        errors++;
        $error("die a differs from its shadow at cycle %0d", cycle_a);
      end
      // the received message has no reset and counts only under its strobe
      checks++;
      if ({a_sb_tx_clk, a_sb_tx_data, a_rx_valid, a_rx_valid ? a_rx_msg : '0, a_crc_error,
           s_sb_mismatch} !==
          {s_sb_tx_clk, s_sb_tx_data, s_sb_rx_valid, s_sb_rx_valid ? s_sb_rx_msg : '0,
           s_sb_crc_error, 1'b0}) begin
        errors++;
        $error("sideband engine of die a differs from its shadow at cycle %0d", cycle_a);
      end
    end
  end

  // state trace
  link_state_e a_state_last = LINK_DISABLED;
  link_state_e b_state_last = LINK_DISABLED;

  always @(posedge clk_a) begin
    if (rst_a_n && a_state != a_state_last) begin
      $display("%0d: die a %s -> %s", cycle_a, a_state_last.name(), a_state.name());
    end
    a_state_last <= a_state;
  end

  always @(posedge clk_b) begin
    if (rst_b_n && b_state != b_state_last) begin
      $display("%0d: die b %s -> %s", cycle_a, b_state_last.name(), b_state.name());
    end
    b_state_last <= b_state;
  end

  // sideband trace
  always @(posedge clk_a) begin
    if (a_rx_valid) begin
      $display("%0d: die a got %s%s", cycle_a, a_rx_msg.mtype.name(),
               a_rx_msg.answer ? " answer" : "");
    end
    if (a_crc_error) $display("%0d: die a got a bad crc", cycle_a);
  end

  always @(posedge clk_b) begin
    if (b_rx_valid) begin
      $display("%0d: die b got %s%s", cycle_a, b_rx_msg.mtype.name(),
               b_rx_msg.answer ? " answer" : "");
    end
    if (b_crc_error) $display("%0d: die b got a bad crc", cycle_a);
  end

  // step rules at each die's ports
  logic a_peer_hello = 1'b0, b_peer_hello = 1'b0;
  logic a_flit_ok = 1'b0, b_flit_ok = 1'b0;
  logic a_deskew_req_last = 1'b0, b_deskew_req_last = 1'b0;
  link_state_e a_step_last = LINK_DISABLED;
  link_state_e b_step_last = LINK_DISABLED;
  int unsigned n_hello_end_a = 0, n_hello_end_b = 0;
  int unsigned n_deskew_req_a = 0, n_deskew_req_b = 0;
  logic a_peer_report = 1'b0, b_peer_report = 1'b0;
  logic a_report_in_hello = 1'b0, b_report_in_hello = 1'b0;
  logic a_session_last = 1'b0, b_session_last = 1'b0;
  int unsigned n_report_end_a = 0, n_report_end_b = 0;
  int unsigned n_report_in_hello_a = 0, n_report_in_hello_b = 0;
  int unsigned n_restart_a = 0, n_restart_b = 0;
  int unsigned n_link_up_abort_a = 0, n_link_up_abort_b = 0;
  int unsigned n_early_request_a = 0, n_early_request_b = 0;

  // sideband steps in training order, the lane test sends no request and belongs to the report step
  function automatic int step_number(input link_state_e state);
    unique case (state)
      LINK_HELLO: return 1;
      LINK_LANE_TEST, LINK_LANE_REPORT: return 2;
      LINK_DESKEW: return 3;
      LINK_LINK_UP: return 4;
      LINK_ACTIVE: return 5;
      default: return 0;
    endcase
  endfunction

  function automatic int request_step(input sb_type_e mtype);
    unique case (mtype)
      SB_LANE_REPORT: return 2;
      SB_DESKEW_DONE: return 3;
      SB_LINK_UP: return 4;
      default: return 0;
    endcase
  endfunction

  // a step request received ahead of its step, which the rules drop and count
  function automatic logic early_request(input logic rx_valid, input sb_msg_t rx_msg,
                                         input link_state_e state);
    return rx_valid && !rx_msg.answer && step_number(state) != 0 &&
        request_step(rx_msg.mtype) > step_number(state);
  endfunction

  always @(posedge clk_a) begin
    logic deskew_req;
    deskew_req = a_req_valid && a_req_msg.mtype == SB_DESKEW_DONE;
    if (!rst_a_n) begin
      a_peer_hello = 1'b0;
      a_flit_ok = 1'b0;
      a_report_in_hello = 1'b0;
    end else begin
      if (a_state == LINK_LANE_TEST && a_step_last == LINK_HELLO) begin
        check(a_peer_hello, "die a leaves HELLO after the peer's HELLO request");
        n_hello_end_a++;
        a_peer_hello = 1'b0;
      end
      if (a_state == LINK_DISABLED) a_peer_hello = 1'b0;
      if (a_rx_valid && !a_rx_msg.answer && a_rx_msg.mtype == SB_HELLO && a_state != LINK_DISABLED)
        a_peer_hello = 1'b1;

      if (!(a_state inside {LINK_LANE_REPORT, LINK_DESKEW})) a_flit_ok = 1'b0;
      if (deskew_req && !a_deskew_req_last) begin
        check(a_flit_ok, "die a requests DESKEW_DONE after a good flit");
        n_deskew_req_a++;
      end
      if (a_good_flit && a_state inside {LINK_LANE_REPORT, LINK_DESKEW}) a_flit_ok = 1'b1;

      // the peer's mask must be one of this attempt
      if (a_state == LINK_DESKEW && a_step_last == LINK_LANE_REPORT) begin
        check(a_peer_report, "die a leaves LANE_REPORT after the peer's report of the attempt");
        n_report_end_a++;
      end
      if (!(a_state inside {LINK_LANE_TEST, LINK_LANE_REPORT})) a_peer_report = 1'b0;
      if (a_rx_valid && !a_rx_msg.answer && a_rx_msg.mtype == SB_LANE_REPORT &&
          a_state inside {LINK_LANE_TEST, LINK_LANE_REPORT})
        a_peer_report = 1'b1;

      // a request of the next step is dropped and counted, the answer and count follow a cycle later
      if (a_report_in_hello) begin
        check(!(a_ans_valid && a_ans_msg.mtype == SB_LANE_REPORT),
              "die a leaves a LANE_REPORT request received in HELLO unanswered");
        check(a_ev_sb_error, "die a counts a LANE_REPORT request received in HELLO");
      end
      a_report_in_hello = a_rx_valid && !a_rx_msg.answer &&
          a_rx_msg.mtype == SB_LANE_REPORT && a_state == LINK_HELLO;
      if (a_report_in_hello) n_report_in_hello_a++;
      if (early_request(a_rx_valid, a_rx_msg, a_state)) n_early_request_a++;

      // the receive side restarts at a cut and when LINK_UP ends without a session
      begin
        logic abort;
        abort = a_step_last == LINK_LINK_UP && !a_session_last &&
            !(a_state inside {LINK_LINK_UP, LINK_ACTIVE});
        check(a_rx_restart == (a_cut || abort), $sformatf(
              "die a restarts its receive side exactly at a cut or an aborted LINK_UP (cycle %0d)",
              cycle_a
              ));
        n_restart_a += a_rx_restart;
        n_link_up_abort_a += abort;
      end
    end
    a_session_last = a_session;
    a_deskew_req_last = deskew_req;
    a_step_last = a_state;
  end

  always @(posedge clk_b) begin
    logic deskew_req;
    deskew_req = b_req_valid && b_req_msg.mtype == SB_DESKEW_DONE;
    if (!rst_b_n) begin
      b_peer_hello = 1'b0;
      b_flit_ok = 1'b0;
      b_report_in_hello = 1'b0;
    end else begin
      if (b_state == LINK_LANE_TEST && b_step_last == LINK_HELLO) begin
        check(b_peer_hello, "die b leaves HELLO after the peer's HELLO request");
        n_hello_end_b++;
        b_peer_hello = 1'b0;
      end
      if (b_state == LINK_DISABLED) b_peer_hello = 1'b0;
      if (b_rx_valid && !b_rx_msg.answer && b_rx_msg.mtype == SB_HELLO && b_state != LINK_DISABLED)
        b_peer_hello = 1'b1;

      if (!(b_state inside {LINK_LANE_REPORT, LINK_DESKEW})) b_flit_ok = 1'b0;
      if (deskew_req && !b_deskew_req_last) begin
        check(b_flit_ok, "die b requests DESKEW_DONE after a good flit");
        n_deskew_req_b++;
      end
      if (b_good_flit && b_state inside {LINK_LANE_REPORT, LINK_DESKEW}) b_flit_ok = 1'b1;

      // the peer's mask must be one of this attempt
      if (b_state == LINK_DESKEW && b_step_last == LINK_LANE_REPORT) begin
        check(b_peer_report, "die b leaves LANE_REPORT after the peer's report of the attempt");
        n_report_end_b++;
      end
      if (!(b_state inside {LINK_LANE_TEST, LINK_LANE_REPORT})) b_peer_report = 1'b0;
      if (b_rx_valid && !b_rx_msg.answer && b_rx_msg.mtype == SB_LANE_REPORT &&
          b_state inside {LINK_LANE_TEST, LINK_LANE_REPORT})
        b_peer_report = 1'b1;

      // a request of the next step is dropped and counted, the answer and count follow a cycle later
      if (b_report_in_hello) begin
        check(!(b_ans_valid && b_ans_msg.mtype == SB_LANE_REPORT),
              "die b leaves a LANE_REPORT request received in HELLO unanswered");
        check(b_ev_sb_error, "die b counts a LANE_REPORT request received in HELLO");
      end
      b_report_in_hello = b_rx_valid && !b_rx_msg.answer &&
          b_rx_msg.mtype == SB_LANE_REPORT && b_state == LINK_HELLO;
      if (b_report_in_hello) n_report_in_hello_b++;
      if (early_request(b_rx_valid, b_rx_msg, b_state)) n_early_request_b++;

      // the receive side restarts at a cut and when LINK_UP ends without a session
      begin
        logic abort;
        abort = b_step_last == LINK_LINK_UP && !b_session_last &&
            !(b_state inside {LINK_LINK_UP, LINK_ACTIVE});
        check(b_rx_restart == (b_cut || abort), $sformatf(
              "die b restarts its receive side exactly at a cut or an aborted LINK_UP (cycle %0d)",
              cycle_a
              ));
        n_restart_b += b_rx_restart;
        n_link_up_abort_b += abort;
      end
    end
    b_session_last = b_session;
    b_deskew_req_last = deskew_req;
    b_step_last = b_state;
  end

  task automatic wait_a(input int unsigned cycles);
    repeat (cycles) @(posedge clk_a);
  endtask

  // cycles until both dies are ACTIVE, or the limit
  task automatic wait_both_active(input int unsigned limit, output int unsigned cycles);
    cycles = 0;
    while (!(a_link_up && b_link_up) && cycles < limit) begin
      @(posedge clk_a);
      cycles++;
    end
    wait_a(4);
  endtask

  task automatic reset_both();
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    wait_a(5);
    @(negedge clk_a) rst_a_n = 1'b1;
    @(negedge clk_b) rst_b_n = 1'b1;
  endtask

  task automatic train_from_reset(input string label);
    int unsigned cycles;
    reset_both();
    wait_both_active(TRAIN_BUDGET, cycles);
    $display("%s: both dies ACTIVE %0d cycles after reset", label, cycles);
    check(a_link_up && b_link_up, "both dies reach ACTIVE within the budget");
  endtask

  task automatic pulse_retrain_a();
    @(negedge clk_a) retrain_a = 1'b1;
    @(negedge clk_a) retrain_a = 1'b0;
  endtask

  // flip one bit of one copy's register for one cycle
  link_fsm_state_t upset_value;

  task automatic upset(input int copy, input int unsigned bit_index);
    @(negedge clk_a);
    case (copy)
      0: begin
        upset_value = u_fsm_a.copy0_q;
        upset_value[bit_index] = !upset_value[bit_index];
        force u_fsm_a.copy0_q = upset_value;
        #1 release u_fsm_a.copy0_q;
      end
      1: begin
        upset_value = u_fsm_a.copy1_q;
        upset_value[bit_index] = !upset_value[bit_index];
        force u_fsm_a.copy1_q = upset_value;
        #1 release u_fsm_a.copy1_q;
      end
      default: begin
        upset_value = u_fsm_a.copy2_q;
        upset_value[bit_index] = !upset_value[bit_index];
        force u_fsm_a.copy2_q = upset_value;
        #1 release u_fsm_a.copy2_q;
      end
    endcase
  endtask

  // flip one bit of one core's result across a clock edge
  task automatic core_upset(input int copy, input int unsigned bit_index);
    @(negedge clk_a);
    case (copy)
      0: begin
        upset_value = u_fsm_a.copy0_next;
        upset_value[bit_index] = !upset_value[bit_index];
        force u_fsm_a.copy0_next = upset_value;
        @(posedge clk_a);
        #1 release u_fsm_a.copy0_next;
      end
      1: begin
        upset_value = u_fsm_a.copy1_next;
        upset_value[bit_index] = !upset_value[bit_index];
        force u_fsm_a.copy1_next = upset_value;
        @(posedge clk_a);
        #1 release u_fsm_a.copy1_next;
      end
      default: begin
        upset_value = u_fsm_a.copy2_next;
        upset_value[bit_index] = !upset_value[bit_index];
        force u_fsm_a.copy2_next = upset_value;
        @(posedge clk_a);
        #1 release u_fsm_a.copy2_next;
      end
    endcase
  endtask

  // flip one bit of one copy of a voted register of die a's sideband engine
  localparam int unsigned SB_TARGETS = 4;
  logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;

  task automatic sb_upset(input int unsigned target, input int unsigned copy,
                          input int unsigned bit_index);
    @(negedge clk_a);
    unique case (target)
      0: `TB_UPSET(u_sb_a.u_answers, copy, bit_index)
      1: `TB_UPSET(u_sb_a.u_request, copy, bit_index)
      2: `TB_UPSET(u_sb_a.u_phy.u_tx_state, copy, bit_index)
      default: `TB_UPSET(u_sb_a.u_phy.u_rx_state, copy, bit_index)
    endcase
  endtask

  // scenarios
  task automatic run_train();
    mask_a = ALL_LANES & ~(18'd1 << 3);
    train_from_reset("train");
    wait_a(5000);
    check(a_link_up && b_link_up, "ACTIVE holds with flits flowing");
    check(a_session && b_session, "both hold a session");
    check(n_cut_a == 0 && n_cut_b == 0, "no cut in the first training");
    check(n_up_a == 1 && n_up_b == 1, "one link-up event each");
    check(n_resume_a == 0 && n_resume_b == 0, "a new session is not resumed");
    check(n_attempt_a == 1 && n_attempt_b == 1, "one attempt each");
    check(n_sberr_a == 0 && n_sberr_b == 0, "no sideband errors");
    check(a_rx_mask == mask_a && b_tx_mask == mask_a, "a to b uses a's receive mask");
    check(b_rx_mask == mask_b && a_tx_mask == mask_b, "b to a uses b's receive mask");
    check(n_repair_a == 1 && n_repair_b == 1, "the spare counted once on each die");
    check(a_fsm_lt_mode == LANE_TX_LINK && a_fsm_lr_mode == LANE_RX_LINK, "die a lanes in LINK");
    check(a_data_en && a_accept_en && b_data_en && b_accept_en, "data enabled");
  endtask

  task automatic run_reset();
    int unsigned cycles;
    train_from_reset("reset");
    wait_a(1000);
    clear_counts();
    @(negedge clk_b) rst_b_n = 1'b0;
    wait_a(20);
    @(negedge clk_b) rst_b_n = 1'b1;
    cycles = 0;
    while (a_link_up && cycles < 4000) begin
      @(posedge clk_a);
      cycles++;
    end
    $display("reset: die a left ACTIVE %0d cycles after die b's reset", cycles);
    check(cycles < WATCHDOG_DEFAULT, "die a retrains on die b's HELLO, ahead of its watchdog");
    wait_both_active(4 * TRAIN_BUDGET, cycles);
    $display("reset: both dies ACTIVE again after %0d cycles", cycles);
    check(a_link_up && b_link_up, "both dies ACTIVE again");
    wait_a(2000);
    check(n_cut_a == 1, "die a cut the session once");
    check(n_cut_b == 0, "die b held no session to cut");
    check(n_resume_a == 0 && n_resume_b == 0, "the new session is not resumed");
    check(a_session && b_session, "a new session is held");
    check(n_up_a == 1 && n_up_b == 1, "one link-up each");
  endtask

  task automatic run_watchdog();
    int unsigned cycles;
    int flips_before;
    int unsigned hello_end_before;
    int unsigned deskew_req_before;
    train_from_reset("watchdog");
    wait_a(2000);
    clear_counts();

    // receive side: no good flits
    block_a = 1'b1;
    cycles  = 0;
    while (a_link_up && cycles < 3000) begin
      @(posedge clk_a);
      cycles++;
    end
    block_a = 1'b0;
    $display("watchdog: flit stop detected after %0d cycles", cycles);
    // the period runs from the last good flit, which can end up to one flit before the stop
    check(cycles + BEATS_PER_FLIT >= WATCHDOG_DEFAULT && cycles < 2048,
          "flit stop detected in time");
    wait_both_active(TRAIN_BUDGET, cycles);
    $display("watchdog: retrained in %0d cycles", cycles);
    check(a_link_up && b_link_up, "retrained after the flit stop");
    check(n_resume_a == 1 && n_resume_b == 1, "the session resumed on both");
    check(n_cut_a == 0 && n_cut_b == 0, "no cut on a retrain");
    check(n_retrain_a == 1 && n_retrain_b == 1, "one retrain each");
    check(a_session && b_session, "session kept");
    check(n_sberr_a == 0 && n_sberr_b == 0, "no sideband errors");
    check(n_retrain_from_a != 0 && retrain_cause_from_a == EXPECT_WATCHDOG,
          "die a sent RETRAIN with the watchdog cause");

    // transmit side: flits outstanding, no acknowledge
    wait_a(2000);
    clear_counts();
    outstanding_a = 1'b1;
    cycles = 0;
    while (a_link_up && cycles < 3000) begin
      @(posedge clk_a);
      cycles++;
    end
    outstanding_a = 1'b0;
    $display("watchdog: acknowledge stall detected after %0d cycles", cycles);
    check(cycles >= WATCHDOG_DEFAULT && cycles < 2048, "acknowledge stall detected in time");
    wait_both_active(TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "retrained after the acknowledge stall");
    check(n_resume_a == 1 && n_resume_b == 1 && n_cut_a == 0 && n_cut_b == 0,
          "session resumed after the acknowledge stall");
    check(n_retrain_from_a != 0 && retrain_cause_from_a == EXPECT_WATCHDOG,
          "die a sent RETRAIN with the watchdog cause after the acknowledge stall");

    // local loss: cut, then a new session
    wait_a(1000);
    clear_counts();
    @(negedge clk_a) loss_a = 1'b1;
    @(negedge clk_a) loss_a = 1'b0;
    wait_a(10);
    check(!a_data_en && !a_session, "data stops at a local loss");
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    wait_a(100);
    check(a_link_up && b_link_up, "trained after a local loss");
    check(n_cut_a == 1 && n_cut_b == 1, "both cut the session after a loss");
    check(n_resume_a == 0 && n_resume_b == 0, "no resume after a loss");
    check(n_loss_from_a != 0 && loss_cause_from_a == EXPECT_UNCORRECTABLE,
          "die a sent LOSS with the uncorrectable-word cause");

    // enable bit cleared on die a
    wait_a(1000);
    clear_counts();
    @(negedge clk_a) enable_a = 1'b0;
    wait_a(10);
    check(a_state == LINK_DISABLED && !a_data_en, "die a disabled");
    check(n_cut_a == 1 && !a_session, "clearing the enable bit cuts the session");
    wait_a(200);
    check(n_cut_a == 1 && !a_session, "no session while disabled");
    @(negedge clk_a) enable_a = 1'b1;
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    wait_a(100);
    $display("watchdog: both ACTIVE %0d cycles after the enable bit was set again", cycles);
    check(a_link_up && b_link_up, "trained after the enable bit was set again");
    check(n_cut_a == 1 && n_cut_b == 1, "die b cuts on a HELLO without a session");
    check(n_resume_a == 0 && n_resume_b == 0, "a new session after the disable");
    check(n_up_a == 1 && n_up_b == 1 && a_session && b_session, "new session held on both");

    // first LINK_UP request of die b lost on the wire
    wait_a(1000);
    clear_counts();
    flips_before = ba_flips;
    corrupt_ba_request = int'(SB_LINK_UP);
    pulse_retrain_a();
    cycles = 0;
    while (ba_flips == flips_before && cycles < TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
    end
    corrupt_ba_request = -1;
    check(ba_flips == flips_before + 1, "one LINK_UP request of die b corrupted");
    cycles = 0;
    while (!a_link_up && cycles < TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
    end
    $display("watchdog: die a ACTIVE after %0d LINK_UP requests of die b", n_link_up_request_a);
    check(a_link_up && n_link_up_request_a != 0,
          "die a waits for the repeated LINK_UP request of die b");

    // die b can time out its LINK_UP step before the late answer arrives, so the
    // attempt count is left unchecked
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    wait_a(100);
    $display("watchdog: after the lost LINK_UP request, attempts a %0d b %0d", n_attempt_a,
             n_attempt_b);
    check(a_link_up && b_link_up, "trained with a lost LINK_UP request");
    check(n_sberr_a == 1 && n_sberr_b == 0, "the corrupted request counted once on die a");
    check(n_cut_a == 0 && n_cut_b == 0 && a_session && b_session, "session kept");
    check(n_up_a != 0 && n_up_b != 0 && n_resume_a == n_up_a && n_resume_b == n_up_b,
          "every ACTIVE entry resumes the session");

    // die a disabled until die b backs off, so b answers a's HELLO before it sends its own
    wait_a(1000);
    clear_counts();
    hello_end_before = n_hello_end_a;
    @(negedge clk_a) enable_a = 1'b0;
    cycles = 0;
    while (b_state != LINK_BACKOFF && cycles < 2 * TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
    end
    $display("watchdog: die b in BACKOFF %0d cycles after die a was disabled", cycles);
    check(b_state == LINK_BACKOFF, "die b backs off while die a is disabled");
    @(negedge clk_a) enable_a = 1'b1;
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    wait_a(100);
    check(a_link_up && b_link_up, "trained after die b's backoff");
    check(n_hello_end_a > hello_end_before, "die a ended a HELLO step after the backoff");
    check(n_cut_a == 1 && n_cut_b == 1 && n_resume_a == 0 && n_resume_b == 0,
          "a new session after the backoff");

    // good flits blocked on die a through a retrain, so its DESKEW_DONE request must wait
    wait_a(1000);
    clear_counts();
    block_a = 1'b1;
    pulse_retrain_a();
    cycles = 0;
    while (a_state != LINK_DESKEW && cycles < TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
    end
    check(a_state == LINK_DESKEW, "die a reaches DESKEW with good flits blocked");
    deskew_req_before = n_deskew_req_a;
    wait_a(200);
    check(a_state == LINK_DESKEW && n_deskew_req_a == deskew_req_before,
          "no DESKEW_DONE request from die a without a good flit");
    block_a = 1'b0;
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    wait_a(100);
    check(a_link_up && b_link_up, "trained once good flits returned");
    check(n_deskew_req_a > deskew_req_before, "die a requested DESKEW_DONE after the block");
    check(n_cut_a == 0 && n_cut_b == 0 && n_resume_a == n_up_a && n_resume_b == n_up_b,
          "session resumed after the blocked retrain");
  endtask

  task automatic run_fail();
    int unsigned cycles;
    int unsigned sberr_failed_a, sberr_failed_b;
    train_from_reset("fail");
    wait_a(1000);
    clear_counts();
    mask_b = ALL_LANES & ~18'h00111;
    pulse_retrain_a();
    cycles = 0;
    while (!(a_failed && b_failed) && cycles < 40000) begin
      @(posedge clk_a);
      cycles++;
    end
    wait_a(4);
    $display("fail: both FAILED after %0d cycles", cycles);
    check(a_failed && b_failed, "both dies FAILED");
    check(n_attempt_a == MAX_ATTEMPTS && n_attempt_b == MAX_ATTEMPTS, "MAX_ATTEMPTS attempts each");
    check(n_failed_a == 1 && n_failed_b == 1, "one failed event each");
    check(n_cut_a == 1 && n_cut_b == 1, "the session is cut at FAILED");
    check(n_up_a == 0 && n_up_b == 0, "never ACTIVE with 15 lanes");
    check(!a_session && !b_session, "no session while FAILED");
    check(a_attempt == ATTEMPT_W'(MAX_ATTEMPTS), "attempt count shows MAX_ATTEMPTS");
    check(n_retrain_from_a != 0 && retrain_cause_from_a == EXPECT_REGISTER,
          "die a sent RETRAIN with the register cause");
    sberr_failed_a = n_sberr_a;
    sberr_failed_b = n_sberr_b;
    wait_a(3000);
    check(a_failed && b_failed, "FAILED holds");
    check(n_sberr_a == sberr_failed_a && n_sberr_b == sberr_failed_b,
          "no sideband error counted in FAILED");
    check(failed_in_session_a || failed_in_session_b, "a die held its session until FAILED");
    check(
        failed_in_session_a == (n_loss_from_a != 0) && failed_in_session_b == (n_loss_from_b != 0),
        "LOSS sent by exactly the dies that failed in a session");
    check(
        (n_loss_from_a == 0 || loss_cause_from_a == EXPECT_LINK_FAILED) &&
          (n_loss_from_b == 0 || loss_cause_from_b == EXPECT_LINK_FAILED),
        "LOSS of a failed link carries the link-failed cause");
    check(!a_req_valid && !b_req_valid, "the LOSS requests were answered");

    // control bit on a, b leaves FAILED on a's HELLO
    clear_counts();
    mask_b = ALL_LANES;
    pulse_retrain_a();
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    $display("fail: both ACTIVE %0d cycles after the retrain bit", cycles);
    check(a_link_up && b_link_up, "FAILED left by the retrain bit and a peer HELLO");
    check(n_attempt_a == 1 && n_attempt_b == 1, "a fresh attempt count");
    check(n_resume_a == 0 && n_resume_b == 0, "new session after FAILED");
  endtask

  // Die b's messages reach die a 150 cycles late, so die a repeats its LOSS before the first answer
  // arrives, and the answer to the repeat comes back in FAILED.
  task automatic run_loss_answer();
    int unsigned cycles;
    int unsigned sberr_failed_a, sberr_failed_b;
    ba_extra_delay = LATE_WIRE_DELAY;
    train_from_reset("loss_answer");
    wait_a(1000);
    clear_counts();
    mask_b = ALL_LANES & ~18'h00111;
    pulse_retrain_a();
    cycles = 0;
    while (!(a_failed && b_failed) && cycles < 40000) begin
      @(posedge clk_a);
      cycles++;
    end
    wait_a(4);
    $display("loss_answer: both FAILED after %0d cycles", cycles);
    check(a_failed && b_failed, "both dies FAILED");
    @(negedge clk_a);
    sberr_failed_a = n_sberr_a;
    sberr_failed_b = n_sberr_b;
    n_failed_rx_counted_a = 0;
    n_failed_rx_counted_b = 0;
    n_failed_sberr_a = 0;
    n_failed_sberr_b = 0;
    wait_a(3000);
    $display("loss_answer: LOSS requests a %0d b %0d, late LOSS answers a %0d b %0d",
             n_loss_from_a, n_loss_from_b, n_late_loss_answer_a, n_late_loss_answer_b);
    check(a_failed && b_failed, "FAILED holds");
    check(!a_req_valid && !b_req_valid, "the LOSS requests were answered");
    check(
        (failed_in_session_a && n_loss_from_a >= 2) || (failed_in_session_b && n_loss_from_b >= 2),
        "a die that failed in its session repeated its LOSS");
    $display("loss_answer: sideband errors in FAILED a %0d b %0d, of messages a %0d b %0d",
             n_sberr_a - sberr_failed_a, n_sberr_b - sberr_failed_b, n_failed_rx_counted_a,
             n_failed_rx_counted_b);
    check(n_late_loss_answer_a + n_late_loss_answer_b != 0, "a late LOSS answer arrived in FAILED");
    check(n_late_loss_counted_a == 0 && n_late_loss_counted_b == 0,
          "no late LOSS answer counted as a sideband error");
    check(
        (n_late_loss_answer_a == 0 || n_sberr_a == sberr_at_late_loss_a) &&
            (n_late_loss_answer_b == 0 || n_sberr_b == sberr_at_late_loss_b),
        "the sideband error count holds from the late LOSS answer on");
    check(n_failed_sberr_a == n_failed_rx_counted_a && n_failed_sberr_b == n_failed_rx_counted_b,
          "in FAILED exactly the messages of the rule table counted as sideband errors");
    check(
        n_sberr_a - sberr_failed_a == n_failed_rx_counted_a &&
            n_sberr_b - sberr_failed_b == n_failed_rx_counted_b,
        "no other sideband error counted in FAILED");

    clear_counts();
    mask_b = ALL_LANES;
    pulse_retrain_a();
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "FAILED left by the retrain bit with the long wire");
  endtask

  task automatic run_sberr();
    int unsigned cycles;
    corrupt_ab_msg = 1;
    corrupt_ba_msg = 5;
    n_early_request_a = 0;
    n_early_request_b = 0;
    train_from_reset("sberr");
    wait_a(500);
    check(ab_flips == 1 && ba_flips == 1, "two bits flipped on the wires");
    // a request of the next step that overtakes a lost answer is dropped and counted as well
    check(n_sberr_a == 1 + n_early_request_a && n_sberr_b == 1 + n_early_request_b,
          "each corrupted message and each request of a later step counted once");
    check(n_cut_a == 0 && n_cut_b == 0 && n_up_a == 1 && n_up_b == 1, "training completed");
    check(n_attempt_a == 1 && n_attempt_b == 1, "the repeats recovered within the first attempt");
    $display(
        "sberr: sideband errors a %0d b %0d, early requests %0d %0d, messages %0d %0d, flips %0d %0d",
        n_sberr_a, n_sberr_b, n_early_request_a, n_early_request_b, ab_msg_count, ba_msg_count,
        ab_flips, ba_flips);
  endtask

  task automatic run_tmr();
    int unsigned cycles;
    int unsigned injected[3];
    int copy;
    injected = '{0, 0, 0};
    reset_both();
    for (int i = 0; i < 60; i++) begin
      wait_a(50 + ($urandom % 200));
      copy = int'($urandom % 3);
      if (i % 4 == 3) core_upset(copy, $urandom % LINK_FSM_STATE_W);
      else upset(copy, $urandom % LINK_FSM_STATE_W);
      injected[copy]++;
      if (i == 30) pulse_retrain_a();
    end
    wait_both_active(TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "ACTIVE with upsets");
    for (int k = 0; k < 3; k++) begin
      $display("tmr: copy %0d upsets %0d mismatch pulses %0d", k, injected[k], n_mismatch[k]);
      check(n_mismatch[k] == injected[k], "one mismatch pulse per upset");
    end
  endtask

  task automatic run_sb_upset();
    int unsigned cycles;
    int unsigned injected;
    int unsigned target_hits[SB_TARGETS];
    int unsigned copy_hits[3];
    int unsigned copy;
    int unsigned target;
    injected = 0;
    target_hits = '{default: 0};
    copy_hits = '{default: 0};
    reset_both();
    clear_counts();
    for (int i = 0; i < 240; i++) begin
      wait_a(2 + ($urandom % 40));
      target = (i + $urandom % 2) % SB_TARGETS;
      copy   = $urandom % 3;
      sb_upset(target, copy, $urandom);
      injected++;
      target_hits[target]++;
      copy_hits[copy]++;
      if (i == 120) pulse_retrain_a();
    end
    wait_both_active(TRAIN_BUDGET, cycles);
    wait_a(10);
    check(a_link_up && b_link_up, "ACTIVE with sideband upsets");
    check(n_crc_error_a == 0 && n_crc_error_b == 0, "no sideband message corrupted");
    check(n_sb_mismatch_b == 0, "no mismatch on die b");
    for (int t = 0; t < SB_TARGETS; t++) check(target_hits[t] != 0, "every register upset");
    for (int k = 0; k < 3; k++) check(copy_hits[k] != 0, "every copy upset");
    $display("sb_upset: %0d upsets, %0d mismatch pulses, copies %0d %0d %0d", injected,
             n_sb_mismatch_a, copy_hits[0], copy_hits[1], copy_hits[2]);
    check(n_sb_mismatch_a == injected, "one mismatch pulse per upset");
  endtask

  // pulse one die's voted_n once the given wire is in the middle of a message
  task automatic voted_pulse_mid(input bit on_b, input bit watch_ba, output bit hit);
    int unsigned target;
    int unsigned length;
    int unsigned cycles;
    target = 8 + $urandom % 48;
    length = 1 + $urandom % 4;
    cycles = 0;
    hit = 1'b0;
    while (cycles < 4 * TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
      if ((watch_ba ? ba_bits : ab_bits) == target) begin
        hit = 1'b1;
        break;
      end
    end
    if (!hit) return;
    if (on_b) begin
      @(negedge clk_b) voted_pulse_b = 1'b1;
      repeat (length) @(negedge clk_b);
      voted_pulse_b = 1'b0;
    end else begin
      @(negedge clk_a) voted_pulse_a = 1'b1;
      repeat (length) @(negedge clk_a);
      voted_pulse_a = 1'b0;
    end
    $display("%0d: voted_n of die %s pulsed for %0d cycles at bit %0d of a message from die %s",
             cycle_a, on_b ? "b" : "a", length, target, watch_ba ? "b" : "a");
  endtask

  task automatic run_sb_voted();
    int unsigned cycles;
    int unsigned pulses[4];
    bit hit;
    pulses = '{default: 0};
    monitor_en = 1'b1;
    reset_both();
    clear_counts();

    // kind 0 die a sending, 1 die b receiving, 2 die b sending, 3 die a receiving
    for (int round = 0; round < 3; round++) begin
      for (int kind = 0; kind < 4; kind++) begin
        voted_pulse_mid(kind == 1 || kind == 2, kind >= 2, hit);
        pulses[kind] += int'(hit);
      end
      wait_both_active(2 * TRAIN_BUDGET, cycles);
      check(a_link_up && b_link_up, "ACTIVE with voted_n pulses in the sideband");
      if (round < 2) pulse_retrain_a();
    end

    // the last messages reach the far receiver
    wait_a(2 * SB_MSG_W * SB_CLK_DIV);
    $display("sb_voted: pulses %0d %0d %0d %0d", pulses[0], pulses[1], pulses[2], pulses[3]);
    $display("sb_voted: a to b sent %0d delivered %0d dropped %0d corrupt %0d bad crc %0d",
             ab_sent, ab_delivered, ab_dropped, ab_corrupt, ab_bad_crc);
    $display("sb_voted: b to a sent %0d delivered %0d dropped %0d corrupt %0d bad crc %0d",
             ba_sent, ba_delivered, ba_dropped, ba_corrupt, ba_bad_crc);
    for (int k = 0; k < 4; k++) check(pulses[k] >= 2, "every kind of pulse placed in a message");
    check(ab_corrupt == 0 && ba_corrupt == 0, "no sideband message delivered corrupt");
    check(ab_bad_crc == 0 && ba_bad_crc == 0, "every message leaves with its own crc");
    check(ab_sent == ab_delivered + ab_dropped && ba_sent == ba_delivered + ba_dropped,
          "every message delivered or dropped");
    check(ab_dropped == n_crc_error_b && ba_dropped == n_crc_error_a,
          "every dropped message counted as a crc error");
    check(ab_dropped == 0 && ba_dropped == 0, "a voted_n pulse drops no message");
    check(ab_sent > 20 && ba_sent > 20, "messages sent in both directions");
    check(n_sberr_a == 0 && n_sberr_b == 0, "no sideband errors counted");
    check(n_cut_a == 0 && n_cut_b == 0, "no session cut");
    check(n_retrain_a == 2, "two retrains of die a");
  endtask

  // clear the enable bit of die a once it is in a state, and set it again
  task automatic disable_in(input link_state_e state);
    int unsigned cycles;
    cycles = 0;
    while (a_state != state && cycles < 60000) begin
      @(posedge clk_a);
      cycles++;
    end
    check(a_state == state, {"die a reaches ", state.name()});
    @(negedge clk_a) enable_a = 1'b0;
    wait_a(3);
    $display("disable: enable bit cleared in %s after %0d cycles", state.name(), cycles);
    check(a_state == LINK_DISABLED, {"clearing the enable bit in ", state.name(), " disables die a"
          });
    check(!a_session && !a_link_up && !a_failed, {
          "no session, ACTIVE or FAILED after ", state.name()});
    check(!a_req_valid && !a_ans_valid, {"sideband silent after ", state.name()});
    wait_a(20);
    @(negedge clk_a) enable_a = 1'b1;
  endtask

  task automatic run_disable();
    int unsigned cycles;
    train_from_reset("disable");
    wait_a(500);
    clear_counts();
    disable_in(LINK_ACTIVE);
    check(n_cut_a == 1, "clearing the enable bit in ACTIVE cuts the session");

    // each training step in turn, as die a trains again after each
    disable_in(LINK_HELLO);
    disable_in(LINK_LANE_TEST);
    disable_in(LINK_LANE_REPORT);
    disable_in(LINK_DESKEW);
    disable_in(LINK_LINK_UP);
    wait_both_active(4 * TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "ACTIVE after the steps were disabled");

    // BACKOFF and FAILED with three lanes of die b bad
    mask_b = ALL_LANES & ~18'h00111;
    pulse_retrain_a();
    disable_in(LINK_BACKOFF);
    disable_in(LINK_FAILED);
    mask_b = ALL_LANES;
    wait_both_active(4 * TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "ACTIVE after FAILED was disabled");

    // HELLO unanswered while die b is held in reset, until die a fails
    clear_counts();
    @(negedge clk_b) rst_b_n = 1'b0;
    cycles = 0;
    while (!a_failed && cycles < 60000) begin
      @(posedge clk_a);
      cycles++;
    end
    $display("disable: die a FAILED %0d cycles after die b was held in reset", cycles);
    check(a_failed, "die a fails with its HELLO unanswered");
    check(n_attempt_a == MAX_ATTEMPTS, "MAX_ATTEMPTS attempts of HELLO");
    @(negedge clk_b) rst_b_n = 1'b1;
    wait_both_active(4 * TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "FAILED left on the HELLO of die b");
  endtask

  task automatic clear_restart_counts();
    n_restart_a = 0;
    n_restart_b = 0;
    n_link_up_abort_a = 0;
    n_link_up_abort_b = 0;
  endtask

  task automatic wait_link_up_abort(input bit on_a, input bit on_b);
    int unsigned cycles = 0;
    while (!((!on_a || n_link_up_abort_a != 0) && (!on_b || n_link_up_abort_b != 0)) &&
           cycles < 2 * TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
    end
    wait_a(4);
  endtask

  task automatic run_link_up_abort();
    int unsigned cycles;

    // every LINK_UP request of die a lost, so both LINK_UP steps time out
    corrupt_ab_request = int'(SB_LINK_UP);
    reset_both();
    clear_restart_counts();
    wait_link_up_abort(1'b1, 1'b1);
    corrupt_ab_request = -1;
    $display("link_up_abort: both LINK_UP steps ended at cycle %0d", cycle_a);
    check(n_link_up_abort_a == 1 && n_link_up_abort_b == 1,
          "both LINK_UP steps end without a session");
    check(n_restart_a == 1 && n_restart_b == 1, "each die restarts its receive side once");
    check(n_cut_a == 0 && n_cut_b == 0 && !a_session && !b_session, "no session and no cut");
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    check(a_link_up && b_link_up, "both dies ACTIVE after the aborted LINK_UP");
    check(n_restart_a == 1 && n_restart_b == 1, "a LINK_UP that ends in ACTIVE restarts nothing");
    check(n_resume_a == 0 && n_resume_b == 0, "the first session is not resumed");

    // die a reset, then its LINK_UP answers lost: die b goes ACTIVE and die a times out
    wait_a(1000);
    clear_counts();
    clear_restart_counts();
    corrupt_ba_answer = int'(SB_LINK_UP);
    @(negedge clk_a) rst_a_n = 1'b0;
    wait_a(20);
    @(negedge clk_a) rst_a_n = 1'b1;
    wait_link_up_abort(1'b1, 1'b0);
    corrupt_ba_answer = -1;
    $display("link_up_abort: die a LINK_UP ended at cycle %0d, die b %s", cycle_a, b_state.name());
    check(n_link_up_abort_a == 1 && n_restart_a == 1 && n_cut_a == 0,
          "die a restarts its receive side once, without a cut");
    check(n_up_b == 1, "die b went ACTIVE while die a was in LINK_UP");
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    wait_a(100);
    check(a_link_up && b_link_up, "both dies ACTIVE again");
    check(n_cut_b == 2 && n_restart_b == 2 && n_link_up_abort_b == 0,
          "die b cuts at die a's reset and at its HELLO after the timeout");
    check(n_restart_a == 1, "die a restarts only at its aborted LINK_UP");
    check(n_resume_a == 0 && n_resume_b == 0, "a new session");
    check(a_session && b_session, "both hold the new session");
  endtask

  task automatic run_report_hello();
    int unsigned cycles = 0;

    // die a retrains as die b starts to send its report, which then reaches die a in HELLO
    reset_both();
    while (!(b_req_valid && b_req_msg.mtype == SB_LANE_REPORT) && cycles < TRAIN_BUDGET) begin
      @(posedge clk_a);
      cycles++;
    end
    check(a_state inside {LINK_LANE_TEST, LINK_LANE_REPORT}, "die a is past HELLO");
    pulse_retrain_a();
    wait_both_active(2 * TRAIN_BUDGET, cycles);
    $display("report_hello: %0d reports of die b in die a's HELLO, both ACTIVE after %0d cycles",
             n_report_in_hello_a, cycles);
    check(n_report_in_hello_a != 0, "a LANE_REPORT request of die b reached die a in HELLO");
    check(n_report_end_a != 0 && n_report_end_b != 0, "both dies passed LANE_REPORT");
    check(a_link_up && b_link_up, "both dies ACTIVE after the retrain");
    check(n_cut_a == 0 && n_cut_b == 0, "no cut");
  endtask

  initial begin
    string scenario;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "train";
    case (scenario)
      "train": run_train();
      "reset": run_reset();
      "watchdog": run_watchdog();
      "fail": run_fail();
      "sberr": run_sberr();
      "tmr": run_tmr();
      "sb_upset": run_sb_upset();
      "sb_voted": run_sb_voted();
      "disable": run_disable();
      "loss_answer": run_loss_answer();
      "link_up_abort": run_link_up_abort();
      "report_hello": run_report_hello();
      default: check(0, "unknown scenario");
    endcase
    wait_a(10);
    if (errors == 0 && checks > 100) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("%0d checks, %0d errors", checks, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (200000) @(posedge clk_a);
    $error("cycle limit reached");
    $display("TEST FAILED");
    $finish;
  end

endmodule
