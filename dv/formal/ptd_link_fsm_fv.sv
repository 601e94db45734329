module ptd_link_fsm_fv
  import ptd_pkg::*;
  import ptd_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_tx_mode_e lt_fsm_mode,
    input logic lr_fsm_test_done,
    input logic [PHY_LANES-1:0] lr_fsm_good_mask,
    input logic lr_fsm_deskew_done,
    input logic rr_fsm_good_flit,
    input logic rr_fsm_crc_error,
    input logic rt_fsm_outstanding,
    input logic rt_fsm_ack_advance,
    input logic rt_fsm_loss,
    input logic sb_lf_rx_valid,
    input sb_msg_t sb_lf_rx_msg,
    input logic sb_lf_crc_error,
    input logic reg_enable,
    input logic reg_retrain,
    input logic [TIMER_W-1:0] reg_watchdog
);

  reset_t dut_rst_n;
  logic started_q = 1'b0;
  logic disagree;
  lane_tx_mode_e clean_fsm_lt_mode;
  logic [PHY_LANES-1:0] clean_fsm_lt_lane_mask;
  lane_rx_mode_e clean_fsm_lr_mode;
  logic [PHY_LANES-1:0] clean_fsm_lr_lane_mask;
  logic clean_fsm_rt_data_en;
  logic clean_fsm_rt_resume;
  logic clean_fsm_rr_accept_en;
  logic clean_fsm_cut;
  logic clean_fsm_rx_restart;
  logic clean_fsm_link_up;
  logic clean_fsm_failed;
  logic clean_lf_sb_req_valid;
  sb_msg_t clean_lf_sb_req_msg;
  logic clean_lf_sb_ans_valid;
  sb_msg_t clean_lf_sb_ans_msg;
  link_state_e clean_fsm_reg_state;
  logic clean_fsm_reg_session;
  logic [PHY_LANES-1:0] clean_fsm_reg_tx_mask;
  logic [PHY_LANES-1:0] clean_fsm_reg_rx_mask;
  logic [ATTEMPT_W-1:0] clean_fsm_reg_attempt;
  logic clean_fsm_reg_retrain;
  logic clean_fsm_reg_lane_repair;
  logic clean_fsm_reg_train_attempt;
  logic clean_fsm_reg_sb_error;
  logic clean_fsm_reg_loss;
  logic clean_fsm_reg_link_failed;
  logic clean_fsm_reg_link_up;
  lane_tx_mode_e upset_fsm_lt_mode;
  logic [PHY_LANES-1:0] upset_fsm_lt_lane_mask;
  lane_rx_mode_e upset_fsm_lr_mode;
  logic [PHY_LANES-1:0] upset_fsm_lr_lane_mask;
  logic upset_fsm_rt_data_en;
  logic upset_fsm_rt_resume;
  logic upset_fsm_rr_accept_en;
  logic upset_fsm_cut;
  logic upset_fsm_rx_restart;
  logic upset_fsm_link_up;
  logic upset_fsm_failed;
  logic upset_lf_sb_req_valid;
  sb_msg_t upset_lf_sb_req_msg;
  logic upset_lf_sb_ans_valid;
  sb_msg_t upset_lf_sb_ans_msg;
  link_state_e upset_fsm_reg_state;
  logic upset_fsm_reg_session;
  logic [PHY_LANES-1:0] upset_fsm_reg_tx_mask;
  logic [PHY_LANES-1:0] upset_fsm_reg_rx_mask;
  logic [ATTEMPT_W-1:0] upset_fsm_reg_attempt;
  logic upset_fsm_reg_retrain;
  logic upset_fsm_reg_lane_repair;
  logic upset_fsm_reg_train_attempt;
  logic upset_fsm_reg_sb_error;
  logic upset_fsm_reg_loss;
  logic upset_fsm_reg_link_failed;
  logic upset_fsm_reg_link_up;

  assign dut_rst_n = reset_of(rst_n);

  // both instances start from reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  ptd_link_fsm u_clean (
      .clk                  (clk),
      .rst_n                (dut_rst_n),
      .fsm_lt_mode          (clean_fsm_lt_mode),
      .fsm_lt_lane_mask     (clean_fsm_lt_lane_mask),
      .lt_fsm_mode          (lt_fsm_mode),
      .fsm_lr_mode          (clean_fsm_lr_mode),
      .fsm_lr_lane_mask     (clean_fsm_lr_lane_mask),
      .lr_fsm_test_done     (lr_fsm_test_done),
      .lr_fsm_good_mask     (lr_fsm_good_mask),
      .lr_fsm_deskew_done   (lr_fsm_deskew_done),
      .rr_fsm_good_flit     (rr_fsm_good_flit),
      .rr_fsm_crc_error     (rr_fsm_crc_error),
      .rt_fsm_outstanding   (rt_fsm_outstanding),
      .rt_fsm_ack_advance   (rt_fsm_ack_advance),
      .rt_fsm_loss          (rt_fsm_loss),
      .fsm_rt_data_en       (clean_fsm_rt_data_en),
      .fsm_rt_resume        (clean_fsm_rt_resume),
      .fsm_rr_accept_en     (clean_fsm_rr_accept_en),
      .fsm_cut              (clean_fsm_cut),
      .fsm_rx_restart       (clean_fsm_rx_restart),
      .fsm_link_up          (clean_fsm_link_up),
      .fsm_failed           (clean_fsm_failed),
      .lf_sb_req_valid      (clean_lf_sb_req_valid),
      .lf_sb_req_msg        (clean_lf_sb_req_msg),
      .lf_sb_ans_valid      (clean_lf_sb_ans_valid),
      .lf_sb_ans_msg        (clean_lf_sb_ans_msg),
      .sb_lf_rx_valid       (sb_lf_rx_valid),
      .sb_lf_rx_msg         (sb_lf_rx_msg),
      .sb_lf_crc_error      (sb_lf_crc_error),
      .reg_enable           (reg_enable),
      .reg_retrain          (reg_retrain),
      .reg_watchdog         (reg_watchdog),
      .fsm_reg_state        (clean_fsm_reg_state),
      .fsm_reg_session      (clean_fsm_reg_session),
      .fsm_reg_tx_mask      (clean_fsm_reg_tx_mask),
      .fsm_reg_rx_mask      (clean_fsm_reg_rx_mask),
      .fsm_reg_attempt      (clean_fsm_reg_attempt),
      .fsm_reg_retrain      (clean_fsm_reg_retrain),
      .fsm_reg_lane_repair  (clean_fsm_reg_lane_repair),
      .fsm_reg_train_attempt(clean_fsm_reg_train_attempt),
      .fsm_reg_sb_error     (clean_fsm_reg_sb_error),
      .fsm_reg_loss         (clean_fsm_reg_loss),
      .fsm_reg_link_failed  (clean_fsm_reg_link_failed),
      .fsm_reg_link_up      (clean_fsm_reg_link_up)
  );

  // one copy or one core of u_upset is cut free by the proof script
  ptd_link_fsm u_upset (
      .clk                  (clk),
      .rst_n                (dut_rst_n),
      .fsm_lt_mode          (upset_fsm_lt_mode),
      .fsm_lt_lane_mask     (upset_fsm_lt_lane_mask),
      .lt_fsm_mode          (lt_fsm_mode),
      .fsm_lr_mode          (upset_fsm_lr_mode),
      .fsm_lr_lane_mask     (upset_fsm_lr_lane_mask),
      .lr_fsm_test_done     (lr_fsm_test_done),
      .lr_fsm_good_mask     (lr_fsm_good_mask),
      .lr_fsm_deskew_done   (lr_fsm_deskew_done),
      .rr_fsm_good_flit     (rr_fsm_good_flit),
      .rr_fsm_crc_error     (rr_fsm_crc_error),
      .rt_fsm_outstanding   (rt_fsm_outstanding),
      .rt_fsm_ack_advance   (rt_fsm_ack_advance),
      .rt_fsm_loss          (rt_fsm_loss),
      .fsm_rt_data_en       (upset_fsm_rt_data_en),
      .fsm_rt_resume        (upset_fsm_rt_resume),
      .fsm_rr_accept_en     (upset_fsm_rr_accept_en),
      .fsm_cut              (upset_fsm_cut),
      .fsm_rx_restart       (upset_fsm_rx_restart),
      .fsm_link_up          (upset_fsm_link_up),
      .fsm_failed           (upset_fsm_failed),
      .lf_sb_req_valid      (upset_lf_sb_req_valid),
      .lf_sb_req_msg        (upset_lf_sb_req_msg),
      .lf_sb_ans_valid      (upset_lf_sb_ans_valid),
      .lf_sb_ans_msg        (upset_lf_sb_ans_msg),
      .sb_lf_rx_valid       (sb_lf_rx_valid),
      .sb_lf_rx_msg         (sb_lf_rx_msg),
      .sb_lf_crc_error      (sb_lf_crc_error),
      .reg_enable           (reg_enable),
      .reg_retrain          (reg_retrain),
      .reg_watchdog         (reg_watchdog),
      .fsm_reg_state        (upset_fsm_reg_state),
      .fsm_reg_session      (upset_fsm_reg_session),
      .fsm_reg_tx_mask      (upset_fsm_reg_tx_mask),
      .fsm_reg_rx_mask      (upset_fsm_reg_rx_mask),
      .fsm_reg_attempt      (upset_fsm_reg_attempt),
      .fsm_reg_retrain      (upset_fsm_reg_retrain),
      .fsm_reg_lane_repair  (upset_fsm_reg_lane_repair),
      .fsm_reg_train_attempt(upset_fsm_reg_train_attempt),
      .fsm_reg_sb_error     (upset_fsm_reg_sb_error),
      .fsm_reg_loss         (upset_fsm_reg_loss),
      .fsm_reg_link_failed  (upset_fsm_reg_link_failed),
      .fsm_reg_link_up      (upset_fsm_reg_link_up)
  );

  // voted state, which makes the output compare inductive
  always_comb begin
    if (started_q) begin
      a_voted_state : assert (u_upset.voted_q == u_clean.voted_q);
    end
  end

  // voted outputs, the mismatch counts aside
  always_comb begin
    if (started_q) begin
      a_fsm_lt_mode : assert (upset_fsm_lt_mode == clean_fsm_lt_mode);
      a_fsm_lt_lane_mask : assert (upset_fsm_lt_lane_mask == clean_fsm_lt_lane_mask);
      a_fsm_lr_mode : assert (upset_fsm_lr_mode == clean_fsm_lr_mode);
      a_fsm_lr_lane_mask : assert (upset_fsm_lr_lane_mask == clean_fsm_lr_lane_mask);
      a_fsm_rt_data_en : assert (upset_fsm_rt_data_en == clean_fsm_rt_data_en);
      a_fsm_rt_resume : assert (upset_fsm_rt_resume == clean_fsm_rt_resume);
      a_fsm_rr_accept_en : assert (upset_fsm_rr_accept_en == clean_fsm_rr_accept_en);
      a_fsm_cut : assert (upset_fsm_cut == clean_fsm_cut);
      a_fsm_rx_restart : assert (upset_fsm_rx_restart == clean_fsm_rx_restart);
      a_fsm_link_up : assert (upset_fsm_link_up == clean_fsm_link_up);
      a_fsm_failed : assert (upset_fsm_failed == clean_fsm_failed);
      a_lf_sb_req_valid : assert (upset_lf_sb_req_valid == clean_lf_sb_req_valid);
      a_lf_sb_req_msg : assert (upset_lf_sb_req_msg == clean_lf_sb_req_msg);
      a_lf_sb_ans_valid : assert (upset_lf_sb_ans_valid == clean_lf_sb_ans_valid);
      a_lf_sb_ans_msg : assert (upset_lf_sb_ans_msg == clean_lf_sb_ans_msg);
      a_fsm_reg_state : assert (upset_fsm_reg_state == clean_fsm_reg_state);
      a_fsm_reg_session : assert (upset_fsm_reg_session == clean_fsm_reg_session);
      a_fsm_reg_tx_mask : assert (upset_fsm_reg_tx_mask == clean_fsm_reg_tx_mask);
      a_fsm_reg_rx_mask : assert (upset_fsm_reg_rx_mask == clean_fsm_reg_rx_mask);
      a_fsm_reg_attempt : assert (upset_fsm_reg_attempt == clean_fsm_reg_attempt);
      a_fsm_reg_retrain : assert (upset_fsm_reg_retrain == clean_fsm_reg_retrain);
      a_fsm_reg_lane_repair : assert (upset_fsm_reg_lane_repair == clean_fsm_reg_lane_repair);
      a_fsm_reg_train_attempt : assert (upset_fsm_reg_train_attempt == clean_fsm_reg_train_attempt);
      a_fsm_reg_sb_error : assert (upset_fsm_reg_sb_error == clean_fsm_reg_sb_error);
      a_fsm_reg_loss : assert (upset_fsm_reg_loss == clean_fsm_reg_loss);
      a_fsm_reg_link_failed : assert (upset_fsm_reg_link_failed == clean_fsm_reg_link_failed);
      a_fsm_reg_link_up : assert (upset_fsm_reg_link_up == clean_fsm_reg_link_up);
    end
  end

  // training moves on while the free part disagrees
  assign disagree = (u_upset.copy0_q != u_upset.copy1_q) || (u_upset.copy1_q != u_upset.copy2_q) ||
      (u_upset.copy0_next != u_upset.copy1_next) || (u_upset.copy1_next != u_upset.copy2_next);

  always_comb begin
    if (started_q && rst_n) begin
      c_lane_test : cover (clean_fsm_reg_state == LINK_LANE_TEST);
      c_deskew : cover (clean_fsm_reg_state == LINK_DESKEW);
      c_disagree : cover (disagree);
      c_disagree_deskew : cover ((clean_fsm_reg_state == LINK_DESKEW) && disagree);
    end
  end

endmodule
