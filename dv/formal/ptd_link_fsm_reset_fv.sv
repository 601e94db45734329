module ptd_link_fsm_reset_fv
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

  rst_tree_t rst_tree_n;
  logic rs_reg_mismatch;
  logic started_q = 1'b0;
  lane_tx_mode_e fsm_lt_mode;
  logic [PHY_LANES-1:0] fsm_lt_lane_mask;
  lane_rx_mode_e fsm_lr_mode;
  logic [PHY_LANES-1:0] fsm_lr_lane_mask;
  logic fsm_rt_data_en;
  logic fsm_rt_resume;
  logic fsm_rr_accept_en;
  logic fsm_cut;
  logic fsm_rx_restart;
  logic fsm_link_up;
  logic fsm_failed;
  logic lf_sb_req_valid;
  sb_msg_t lf_sb_req_msg;
  logic lf_sb_ans_valid;
  sb_msg_t lf_sb_ans_msg;
  link_state_e fsm_reg_state;
  logic fsm_reg_session;
  logic [PHY_LANES-1:0] fsm_reg_tx_mask;
  logic [PHY_LANES-1:0] fsm_reg_rx_mask;
  logic [ATTEMPT_W-1:0] fsm_reg_attempt;
  logic fsm_reg_retrain;
  logic fsm_reg_lane_repair;
  logic fsm_reg_train_attempt;
  logic [2:0] fsm_reg_tmr_mismatch;
  logic fsm_reg_sb_error;
  logic fsm_reg_loss;
  logic fsm_reg_link_failed;
  logic fsm_reg_link_up;

  // power-up with the reset pin asserted
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  ptd_reset_sync u_reset_sync (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_tree_n     (rst_tree_n),
      .rs_reg_mismatch(rs_reg_mismatch)
  );

  ptd_link_fsm u_link_fsm (
      .clk                  (clk),
      .rst_n                (rst_tree_n),
      .fsm_lt_mode          (fsm_lt_mode),
      .fsm_lt_lane_mask     (fsm_lt_lane_mask),
      .lt_fsm_mode          (lt_fsm_mode),
      .fsm_lr_mode          (fsm_lr_mode),
      .fsm_lr_lane_mask     (fsm_lr_lane_mask),
      .lr_fsm_test_done     (lr_fsm_test_done),
      .lr_fsm_good_mask     (lr_fsm_good_mask),
      .lr_fsm_deskew_done   (lr_fsm_deskew_done),
      .rr_fsm_good_flit     (rr_fsm_good_flit),
      .rr_fsm_crc_error     (rr_fsm_crc_error),
      .rt_fsm_outstanding   (rt_fsm_outstanding),
      .rt_fsm_ack_advance   (rt_fsm_ack_advance),
      .rt_fsm_loss          (rt_fsm_loss),
      .fsm_rt_data_en       (fsm_rt_data_en),
      .fsm_rt_resume        (fsm_rt_resume),
      .fsm_rr_accept_en     (fsm_rr_accept_en),
      .fsm_cut              (fsm_cut),
      .fsm_rx_restart       (fsm_rx_restart),
      .fsm_link_up          (fsm_link_up),
      .fsm_failed           (fsm_failed),
      .lf_sb_req_valid      (lf_sb_req_valid),
      .lf_sb_req_msg        (lf_sb_req_msg),
      .lf_sb_ans_valid      (lf_sb_ans_valid),
      .lf_sb_ans_msg        (lf_sb_ans_msg),
      .sb_lf_rx_valid       (sb_lf_rx_valid),
      .sb_lf_rx_msg         (sb_lf_rx_msg),
      .sb_lf_crc_error      (sb_lf_crc_error),
      .reg_enable           (reg_enable),
      .reg_retrain          (reg_retrain),
      .reg_watchdog         (reg_watchdog),
      .fsm_reg_state        (fsm_reg_state),
      .fsm_reg_session      (fsm_reg_session),
      .fsm_reg_tx_mask      (fsm_reg_tx_mask),
      .fsm_reg_rx_mask      (fsm_reg_rx_mask),
      .fsm_reg_attempt      (fsm_reg_attempt),
      .fsm_reg_retrain      (fsm_reg_retrain),
      .fsm_reg_lane_repair  (fsm_reg_lane_repair),
      .fsm_reg_train_attempt(fsm_reg_train_attempt),
      .fsm_reg_tmr_mismatch (fsm_reg_tmr_mismatch),
      .fsm_reg_sb_error     (fsm_reg_sb_error),
      .fsm_reg_loss         (fsm_reg_loss),
      .fsm_reg_link_failed  (fsm_reg_link_failed),
      .fsm_reg_link_up      (fsm_reg_link_up)
  );

  // the synchronizer releases the copy trees and the voted net together
  always_comb begin
    a_tree : assert (rst_tree_n == reset_of(rst_tree_n.voted_n));
  end

  ptd_reset_window u_link_up_window (
      .clk  (clk),
      .rst_n(rst_tree_n),
      .quiet(!fsm_link_up)
  );

  ptd_reset_window u_lr_mode_window (
      .clk  (clk),
      .rst_n(rst_tree_n),
      .quiet(fsm_lr_mode == LANE_RX_OFF)
  );

  // lanes leave OFF in the cycle after the window
  always_comb begin
    if (started_q) begin
      c_lr_mode : cover (!u_lr_mode_window.window && fsm_lr_mode != LANE_RX_OFF);
    end
  end

endmodule
