module ptd_link_fsm
  import ptd_pkg::*;
  import ptd_link_fsm_pkg::*;
(
    input logic clk,
    input ptd_pkg::rst_tree_t rst_n,
    // lane adapter
    output lane_tx_mode_e fsm_lt_mode,
    output logic [PHY_LANES-1:0] fsm_lt_lane_mask,
    input lane_tx_mode_e lt_fsm_mode,
    output lane_rx_mode_e fsm_lr_mode,
    output logic [PHY_LANES-1:0] fsm_lr_lane_mask,
    input logic lr_fsm_test_done,
    input logic [PHY_LANES-1:0] lr_fsm_good_mask,
    input logic lr_fsm_deskew_done,
    // retry units
    input logic rr_fsm_good_flit,
    // verilator lint_off UNUSEDSIGNAL
    input logic rr_fsm_crc_error,  // counted by the retry receiver, not here
    // verilator lint_on UNUSEDSIGNAL
    input logic rt_fsm_outstanding,
    input logic rt_fsm_ack_advance,
    input logic rt_fsm_loss,
    output logic fsm_rt_data_en,
    output logic fsm_rt_resume,
    output logic fsm_rr_accept_en,
    // session
    output logic fsm_cut,
    output logic fsm_rx_restart,
    output logic fsm_link_up,
    output logic fsm_failed,
    // sideband engine (ports below are the designer's)
    output logic lf_sb_req_valid,
    output sb_msg_t lf_sb_req_msg,
    output logic lf_sb_ans_valid,
    output sb_msg_t lf_sb_ans_msg,
    input logic sb_lf_rx_valid,
    input sb_msg_t sb_lf_rx_msg,
    input logic sb_lf_crc_error,
    // registers
    input logic reg_enable,
    input logic reg_retrain,
    input logic [TIMER_W-1:0] reg_watchdog,
    output link_state_e fsm_reg_state,
    output logic fsm_reg_session,
    output logic [PHY_LANES-1:0] fsm_reg_tx_mask,
    output logic [PHY_LANES-1:0] fsm_reg_rx_mask,
    output logic [ATTEMPT_W-1:0] fsm_reg_attempt,
    output logic fsm_reg_retrain,
    output logic fsm_reg_lane_repair,
    output logic fsm_reg_train_attempt,
    output logic [2:0] fsm_reg_tmr_mismatch,
    output logic fsm_reg_sb_error,
    output logic fsm_reg_loss,
    output logic fsm_reg_link_failed,
    output logic fsm_reg_link_up
);

  (* keep = "true" *) link_fsm_state_t copy0_q;
  (* keep = "true" *) link_fsm_state_t copy1_q;
  (* keep = "true" *) link_fsm_state_t copy2_q;
  link_fsm_state_t voted_q;
  link_fsm_state_t copy0_next;
  link_fsm_state_t copy1_next;
  link_fsm_state_t copy2_next;
  logic [LINK_FSM_STATE_W-1:0] voted_q_bits;
  logic [2:0] state_mismatch;

  // vote of the registers
  ptd_tmr_voter #(
      .WIDTH(LINK_FSM_STATE_W)
  ) u_state_voter (
      .copy0   (copy0_q),
      .copy1   (copy1_q),
      .copy2   (copy2_q),
      .voted   (voted_q_bits),
      .mismatch(state_mismatch)
  );

  assign voted_q = link_fsm_state_t'(voted_q_bits);

  // three copies of the next-state logic, all from the voted state
  (* keep_hierarchy = "yes" *)
  ptd_link_fsm_core u_core0 (
      .voted_state       (voted_q),
      .lt_fsm_mode       (lt_fsm_mode),
      .lr_fsm_test_done  (lr_fsm_test_done),
      .lr_fsm_good_mask  (lr_fsm_good_mask),
      .lr_fsm_deskew_done(lr_fsm_deskew_done),
      .rr_fsm_good_flit  (rr_fsm_good_flit),
      .rt_fsm_outstanding(rt_fsm_outstanding),
      .rt_fsm_ack_advance(rt_fsm_ack_advance),
      .rt_fsm_loss       (rt_fsm_loss),
      .sb_lf_rx_valid    (sb_lf_rx_valid),
      .sb_lf_rx_msg      (sb_lf_rx_msg),
      .sb_lf_crc_error   (sb_lf_crc_error),
      .reg_enable        (reg_enable),
      .reg_retrain       (reg_retrain),
      .reg_watchdog      (reg_watchdog),
      .next_state        (copy0_next)
  );

  (* keep_hierarchy = "yes" *) ptd_link_fsm_core u_core1 (
      .voted_state       (voted_q),
      .lt_fsm_mode       (lt_fsm_mode),
      .lr_fsm_test_done  (lr_fsm_test_done),
      .lr_fsm_good_mask  (lr_fsm_good_mask),
      .lr_fsm_deskew_done(lr_fsm_deskew_done),
      .rr_fsm_good_flit  (rr_fsm_good_flit),
      .rt_fsm_outstanding(rt_fsm_outstanding),
      .rt_fsm_ack_advance(rt_fsm_ack_advance),
      .rt_fsm_loss       (rt_fsm_loss),
      .sb_lf_rx_valid    (sb_lf_rx_valid),
      .sb_lf_rx_msg      (sb_lf_rx_msg),
      .sb_lf_crc_error   (sb_lf_crc_error),
      .reg_enable        (reg_enable),
      .reg_retrain       (reg_retrain),
      .reg_watchdog      (reg_watchdog),
      .next_state        (copy1_next)
  );

  (* keep_hierarchy = "yes" *) ptd_link_fsm_core u_core2 (
      .voted_state       (voted_q),
      .lt_fsm_mode       (lt_fsm_mode),
      .lr_fsm_test_done  (lr_fsm_test_done),
      .lr_fsm_good_mask  (lr_fsm_good_mask),
      .lr_fsm_deskew_done(lr_fsm_deskew_done),
      .rr_fsm_good_flit  (rr_fsm_good_flit),
      .rt_fsm_outstanding(rt_fsm_outstanding),
      .rt_fsm_ack_advance(rt_fsm_ack_advance),
      .rt_fsm_loss       (rt_fsm_loss),
      .sb_lf_rx_valid    (sb_lf_rx_valid),
      .sb_lf_rx_msg      (sb_lf_rx_msg),
      .sb_lf_crc_error   (sb_lf_crc_error),
      .reg_enable        (reg_enable),
      .reg_retrain       (reg_retrain),
      .reg_watchdog      (reg_watchdog),
      .next_state        (copy2_next)
  );

  // each copy loads its own core, so a transient in one core shows as a copy mismatch and is outvoted
  always_ff @(posedge clk or negedge rst_n.copy_n[0]) begin
    if (!rst_n.copy_n[0]) begin
      copy0_q <= '0;
    end else begin
      copy0_q <= copy0_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n.copy_n[1]) begin
    if (!rst_n.copy_n[1]) begin
      copy1_q <= '0;
    end else begin
      copy1_q <= copy1_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n.copy_n[2]) begin
    if (!rst_n.copy_n[2]) begin
      copy2_q <= '0;
    end else begin
      copy2_q <= copy2_next;
    end
  end

  // mismatch event one cycle late, off the voter paths
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      fsm_reg_tmr_mismatch <= '0;
    end else begin
      fsm_reg_tmr_mismatch <= state_mismatch;
    end
  end

  // lane adapter
  assign fsm_lt_mode = voted_q.tx_mode;
  assign fsm_lt_lane_mask = voted_q.tx_mask;
  assign fsm_lr_mode = voted_q.rx_mode;
  assign fsm_lr_lane_mask = voted_q.rx_mask;

  // retry units and session
  assign fsm_rt_data_en = voted_q.state == LINK_ACTIVE;
  assign fsm_rt_resume = voted_q.resume;
  assign fsm_rr_accept_en = voted_q.state inside {LINK_LINK_UP, LINK_ACTIVE};
  assign fsm_cut = voted_q.cut;
  assign fsm_rx_restart = voted_q.rx_restart;
  assign fsm_link_up = voted_q.state == LINK_ACTIVE;
  assign fsm_failed = voted_q.state == LINK_FAILED;

  // sideband messages
  always_comb begin
    lf_sb_req_msg = '0;
    lf_sb_req_msg.mtype = voted_q.req_type;
    lf_sb_req_msg.session = voted_q.session;
    lf_sb_req_msg.lane_mask = voted_q.rx_mask;
    lf_sb_req_msg.cause = voted_q.cause;
    lf_sb_req_msg.attempt = voted_q.attempt;
    lf_sb_ans_msg = lf_sb_req_msg;
    lf_sb_ans_msg.mtype = voted_q.ans_type;
    lf_sb_ans_msg.answer = 1'b1;
  end

  assign lf_sb_req_valid = voted_q.req_valid;
  assign lf_sb_ans_valid = voted_q.ans_valid;

  // status and events
  assign fsm_reg_state = voted_q.state;
  assign fsm_reg_session = voted_q.session;
  assign fsm_reg_tx_mask = voted_q.tx_mask;
  assign fsm_reg_rx_mask = voted_q.rx_mask;
  assign fsm_reg_attempt = voted_q.attempt;
  assign fsm_reg_retrain = voted_q.retrain;
  assign fsm_reg_lane_repair = voted_q.lane_repair;
  assign fsm_reg_train_attempt = voted_q.train_attempt;
  assign fsm_reg_sb_error = voted_q.sb_error;
  assign fsm_reg_loss = voted_q.cut;
  assign fsm_reg_link_failed = voted_q.link_failed;
  assign fsm_reg_link_up = voted_q.link_up;

endmodule
