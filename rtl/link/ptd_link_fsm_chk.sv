module ptd_link_fsm_chk
  import ptd_pkg::*;
  import ptd_link_fsm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] copy_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input link_fsm_state_t voted_q,  // only some fields are checked
    // verilator lint_on UNUSEDSIGNAL
    input logic [2:0] state_mismatch,
    input lane_tx_mode_e fsm_lt_mode,
    input lane_tx_mode_e lt_fsm_mode,
    input lane_rx_mode_e fsm_lr_mode,
    input logic fsm_rt_data_en,
    input logic fsm_rt_resume,
    input logic fsm_rr_accept_en,
    input logic fsm_cut,
    input logic fsm_rx_restart,
    input logic fsm_link_up,
    input logic fsm_failed,
    input logic lf_sb_req_valid,
    // verilator lint_off UNUSEDSIGNAL
    input sb_msg_t lf_sb_req_msg,  // only the type and cause are checked
    // verilator lint_on UNUSEDSIGNAL
    input logic lf_sb_ans_valid,
    input logic sb_lf_rx_valid,
    // verilator lint_off UNUSEDSIGNAL
    input sb_msg_t sb_lf_rx_msg,  // type, answer and session are checked
    // verilator lint_on UNUSEDSIGNAL
    input logic fsm_reg_session,
    input logic fsm_reg_link_up,
    input logic fsm_reg_train_attempt,
    input logic fsm_reg_link_failed,
    input logic fsm_reg_sb_error,
    input logic reg_enable,
    input logic rt_fsm_loss,
    input logic rt_fsm_outstanding,
    input logic rt_fsm_ack_advance,
    input logic rr_fsm_good_flit,
    input logic [TIMER_W-1:0] reg_watchdog
);

  function automatic logic tx_step_legal(input lane_tx_mode_e from, input lane_tx_mode_e to);
    unique case (to)
      LANE_TX_OFF:   return 1'b1;
      LANE_TX_ALIGN: return from inside {LANE_TX_OFF, LANE_TX_PRBS, LANE_TX_LINK};
      LANE_TX_PRBS:  return from == LANE_TX_ALIGN;
      LANE_TX_LINK:  return from == LANE_TX_PRBS;
      default:       return 1'b0;
    endcase
  endfunction

  function automatic logic rx_step_legal(input lane_rx_mode_e from, input lane_rx_mode_e to);
    unique case (to)
      LANE_RX_OFF:   return 1'b1;
      LANE_RX_ALIGN: return from inside {LANE_RX_OFF, LANE_RX_TEST, LANE_RX_LINK};
      LANE_RX_TEST:  return from == LANE_RX_ALIGN;
      LANE_RX_LINK:  return from == LANE_RX_TEST;
      default:       return 1'b0;
    endcase
  endfunction

  // peer LINK_UP request of the current attempt
  logic peer_link_up_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_link_up_seen <= 1'b0;
    end else if (voted_q.state inside {LINK_DISABLED, LINK_HELLO, LINK_BACKOFF, LINK_FAILED}) begin
      peer_link_up_seen <= 1'b0;
    end else if (sb_lf_rx_valid && !sb_lf_rx_msg.answer && sb_lf_rx_msg.mtype == SB_LINK_UP) begin
      peer_link_up_seen <= 1'b1;
    end
  end

  // watchdog timers of the specification, kept apart from the design's timer fields
  localparam int unsigned WATCHDOG_COUNT_W = TIMER_W + 1;

  logic [WATCHDOG_COUNT_W-1:0] ack_stall_q;
  logic [WATCHDOG_COUNT_W-1:0] rx_quiet_q;
  logic                        ack_stalled;
  logic                        ack_expired;
  logic                        rx_expired;
  logic                        ack_expired_q;
  logic                        rx_expired_q;

  assign ack_stalled = rt_fsm_outstanding && !rt_fsm_ack_advance;
  assign ack_expired = reg_watchdog != '0 && ack_stalled &&
      ack_stall_q + 1'b1 >= WATCHDOG_COUNT_W'(reg_watchdog);
  assign rx_expired = reg_watchdog != '0 && !rr_fsm_good_flit &&
      rx_quiet_q + 1'b1 >= WATCHDOG_COUNT_W'(reg_watchdog);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_stall_q <= '0;
      rx_quiet_q <= '0;
      ack_expired_q <= 1'b0;
      rx_expired_q <= 1'b0;
    end else begin
      if (voted_q.state != LINK_ACTIVE || !ack_stalled) begin
        ack_stall_q <= '0;
      end else if (ack_stall_q != '1) begin
        ack_stall_q <= ack_stall_q + 1'b1;
      end
      if (voted_q.state != LINK_ACTIVE || rr_fsm_good_flit) begin
        rx_quiet_q <= '0;
      end else if (rx_quiet_q != '1) begin
        rx_quiet_q <= rx_quiet_q + 1'b1;
      end
      ack_expired_q <= voted_q.state == LINK_ACTIVE && ack_expired;
      rx_expired_q  <= voted_q.state == LINK_ACTIVE && rx_expired;
    end
  end

  // state legality
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) voted_q.state <= LINK_FAILED)
  else $error("ptd_link_fsm: illegal state %0d", voted_q.state);

  a_attempt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      voted_q.attempt <= ATTEMPT_W'(MAX_ATTEMPTS) &&
      (voted_q.state == LINK_DISABLED || voted_q.attempt != '0))
  else $error("ptd_link_fsm: attempt %0d out of range", voted_q.attempt);

  a_attempt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsm_reg_train_attempt |-> voted_q.state == LINK_HELLO && voted_q.step_timer == '0)
  else $error("ptd_link_fsm: attempt counted outside the start of HELLO");

  a_failed_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fsm_failed) |-> fsm_reg_link_failed)
  else $error("ptd_link_fsm: FAILED entered without its event");

  // pulses
  a_cut_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_cut |=> !fsm_cut)
  else $error("ptd_link_fsm: cut longer than a cycle");

  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_rt_resume |-> $rose(fsm_link_up))
  else $error("ptd_link_fsm: resume outside ACTIVE entry");

  a_link_up_event :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fsm_link_up) == fsm_reg_link_up)
  else $error("ptd_link_fsm: link-up event and ACTIVE entry disagree");

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsm_link_up && fsm_failed))
  else $error("ptd_link_fsm: ACTIVE and FAILED together");

  a_data_active :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_rt_data_en |-> fsm_link_up)
  else $error("ptd_link_fsm: data enabled outside ACTIVE");

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsm_rr_accept_en == (voted_q.state inside {LINK_LINK_UP, LINK_ACTIVE}))
  else $error("ptd_link_fsm: accept enable outside LINK_UP and ACTIVE");

  // sessions
  a_cut_session :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_cut |-> !fsm_reg_session && $past(
      fsm_reg_session
  ))
  else $error("ptd_link_fsm: cut without a session dropping");

  a_session_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(fsm_reg_session) |-> fsm_cut)
  else $error("ptd_link_fsm: session dropped without a cut");

  a_session_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fsm_reg_session
  ) |-> $rose(
      fsm_link_up
  ))
  else $error("ptd_link_fsm: session started outside ACTIVE entry");

  a_session_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      voted_q.state == LINK_DISABLED |-> !fsm_reg_session)
  else $error("ptd_link_fsm: session held while disabled");

  // the receive side restarts at a cut and when a LINK_UP step ends without a session
  a_rx_restart :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_rx_restart == (fsm_cut || ($past(
      voted_q.state
  ) == LINK_LINK_UP && !$past(
      fsm_reg_session
  ) && !(voted_q.state inside {LINK_LINK_UP, LINK_ACTIVE}))))
  else $error("ptd_link_fsm: receive restart does not follow the cut and the end of LINK_UP");

  a_peer_no_session_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_lf_rx_valid && sb_lf_rx_msg.mtype == SB_HELLO && !sb_lf_rx_msg.session &&
      fsm_reg_session |=> fsm_cut)
  else $error("ptd_link_fsm: HELLO without a session did not cut the session");

  a_active_peer_link_up :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fsm_link_up) |-> peer_link_up_seen)
  else $error("ptd_link_fsm: ACTIVE entered without a LINK_UP request from the peer");

  // watchdog
  a_watchdog_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      voted_q.state == LINK_ACTIVE && (ack_expired || rx_expired) |=> voted_q.state != LINK_ACTIVE)
  else $error("ptd_link_fsm: ACTIVE held after a watchdog period");

  a_watchdog_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_reg_train_attempt && $past(
      voted_q.state
  ) == LINK_ACTIVE && voted_q.cause == CAUSE_WATCHDOG |-> ack_expired_q || rx_expired_q)
  else $error("ptd_link_fsm: watchdog retrain before a watchdog period");

  // vote
  a_single_upset :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(state_mismatch))
  else $error("ptd_link_fsm: more than one copy differs from the vote");

  // a copy held by its own reset net reloads at the first edge after the net rises
  a_upset_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) |state_mismatch && &copy_rst_n |=> state_mismatch == '0)
  else $error("ptd_link_fsm: copy not repaired by the next load");

  // lane modes
  a_tx_mode_step :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fsm_lt_mode
  ) |-> tx_step_legal(
      $past(fsm_lt_mode), fsm_lt_mode
  ))
  else $error("ptd_link_fsm: tx mode %0d to %0d", $past(fsm_lt_mode), fsm_lt_mode);

  a_rx_mode_step :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fsm_lr_mode
  ) |-> rx_step_legal(
      $past(fsm_lr_mode), fsm_lr_mode
  ))
  else $error("ptd_link_fsm: rx mode %0d to %0d", $past(fsm_lr_mode), fsm_lr_mode);

  a_tx_mode_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(voted_q.state inside {LINK_HELLO, LINK_BACKOFF}) || fsm_lt_mode == LANE_TX_ALIGN) &&
      (!(voted_q.state == LINK_LANE_TEST) || fsm_lt_mode == LANE_TX_PRBS) &&
      (!(voted_q.state inside {LINK_DESKEW, LINK_LINK_UP, LINK_ACTIVE}) || fsm_lt_mode == LANE_TX_LINK) &&
      (!(voted_q.state == LINK_DISABLED) || fsm_lt_mode == LANE_TX_OFF))
  else $error("ptd_link_fsm: tx mode %0d in state %0d", fsm_lt_mode, voted_q.state);

  a_rx_mode_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(voted_q.state inside {LINK_HELLO, LINK_BACKOFF}) || fsm_lr_mode == LANE_RX_ALIGN) &&
      (!(voted_q.state == LINK_LANE_TEST) || fsm_lr_mode == LANE_RX_TEST) &&
      (!(voted_q.state == LINK_DISABLED) || fsm_lr_mode == LANE_RX_OFF))
  else $error("ptd_link_fsm: rx mode %0d in state %0d", fsm_lr_mode, voted_q.state);

  a_hello_on_wire :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      voted_q.state
  ) == LINK_HELLO && voted_q.state == LINK_LANE_TEST |-> $past(
      lt_fsm_mode
  ) == LANE_TX_ALIGN)
  else $error("ptd_link_fsm: HELLO finished before ALIGN was on the wire");

  // sideband
  a_hello_request_wire :
  assert property (@(posedge clk) disable iff (!rst_n)
      lf_sb_req_valid && lf_sb_req_msg.mtype == SB_HELLO |-> fsm_lt_mode == LANE_TX_ALIGN)
  else $error("ptd_link_fsm: HELLO requested while the lanes are not aligning");

  a_request_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lf_sb_req_valid |-> voted_q.state inside {LINK_HELLO, LINK_LANE_REPORT, LINK_DESKEW,
                                                LINK_LINK_UP} ||
      (voted_q.state == LINK_FAILED && lf_sb_req_msg.mtype == SB_LOSS &&
       lf_sb_req_msg.cause == CAUSE_LINK_FAILED))
  else $error("ptd_link_fsm: request in state %0d", voted_q.state);

  // step requests of the current or the previous step are answered, the others dropped and counted
  logic [2:0] current_step;
  logic [2:0] request_step;
  logic step_request;
  logic step_request_expected;

  assign current_step = step_of(voted_q.state);
  assign request_step = sb_lf_rx_msg.mtype[2:0];
  assign step_request = sb_lf_rx_valid && !sb_lf_rx_msg.answer &&
      sb_lf_rx_msg.mtype inside {SB_LANE_REPORT, SB_DESKEW_DONE, SB_LINK_UP};
  assign step_request_expected = current_step != STEP_NONE &&
      (request_step == current_step || request_step + 3'd1 == current_step);

  a_step_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_request && step_request_expected && reg_enable |=> lf_sb_ans_valid && !fsm_reg_sb_error)
  else $error("ptd_link_fsm: request of the current or the previous step not answered");

  a_step_request_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_request && !step_request_expected && voted_q.state != LINK_DISABLED |=>
      !lf_sb_ans_valid && fsm_reg_sb_error)
  else $error("ptd_link_fsm: request outside the current and the previous step not dropped");

  a_silent_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      voted_q.state == LINK_DISABLED |-> !lf_sb_req_valid && !lf_sb_ans_valid)
  else $error("ptd_link_fsm: sideband used while disabled");

  // cover points
  logic [             3:0] state_value;
  logic [             3:0] state_prev_q;
  logic                    step_failed;
  logic [LANE_COUNT_W-1:0] usable_lanes;
  logic [LANE_COUNT_W-1:0] repair_lanes_q;
  logic                    cut_disable_q;
  logic                    cut_peer_reset_q;
  logic                    cut_peer_loss_q;
  logic                    cut_local_q;

  assign state_value = 4'(voted_q.state);
  assign step_failed = state_prev_q inside {4'(LINK_HELLO), 4'(LINK_LANE_TEST), 4'(LINK_LANE_REPORT),
                                            4'(LINK_DESKEW), 4'(LINK_LINK_UP)} &&
      voted_q.state inside {LINK_BACKOFF, LINK_FAILED};
  assign usable_lanes = lane_count(
      voted_q.rx_mask
  ) < lane_count(
      voted_q.tx_mask
  ) ? lane_count(
      voted_q.rx_mask
  ) : lane_count(
      voted_q.tx_mask
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev_q <= 4'(LINK_DISABLED);
      cut_disable_q <= 1'b0;
      cut_peer_reset_q <= 1'b0;
      cut_peer_loss_q <= 1'b0;
      cut_local_q <= 1'b0;
    end else begin
      state_prev_q <= state_value;
      cut_disable_q <= !reg_enable;
      cut_peer_reset_q <= sb_lf_rx_valid && sb_lf_rx_msg.mtype == SB_HELLO && !sb_lf_rx_msg.session;
      cut_peer_loss_q <= sb_lf_rx_valid && !sb_lf_rx_msg.answer && sb_lf_rx_msg.mtype == SB_LOSS;
      cut_local_q <= rt_fsm_loss;
    end
  end

  // lanes in use at the last entry to DESKEW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_lanes_q <= LANE_COUNT_W'(PHY_LANES);
    end else if (state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_DESKEW) begin
      repair_lanes_q <= usable_lanes;
    end
  end

  // Each point is a cover property of its own, because Verilator samples the signals of the first
  // checker instance in the covergroups of every instance.
  c_state_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_DISABLED);

  c_state_hello :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_HELLO);

  c_state_lane_test :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_LANE_TEST);

  c_state_lane_report :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_LANE_REPORT);

  c_state_deskew :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_DESKEW);

  c_state_link_up :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_LINK_UP);

  c_state_active :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_ACTIVE);

  c_state_backoff :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_BACKOFF);

  c_state_failed :
  cover property (@(posedge clk) disable iff (!rst_n) voted_q.state == LINK_FAILED);

  c_disabled_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_DISABLED) && voted_q.state == LINK_HELLO);

  c_hello_to_lane_test :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_HELLO) && voted_q.state == LINK_LANE_TEST);

  c_lane_test_to_lane_report :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_TEST) && voted_q.state == LINK_LANE_REPORT);

  c_lane_report_to_deskew :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_DESKEW);

  c_deskew_to_link_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_DESKEW) && voted_q.state == LINK_LINK_UP);

  c_link_up_to_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LINK_UP) && voted_q.state == LINK_ACTIVE);

  c_backoff_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_BACKOFF) && voted_q.state == LINK_HELLO);

  c_hello_to_backoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_HELLO) && voted_q.state == LINK_BACKOFF);

  c_lane_test_to_backoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_TEST) && voted_q.state == LINK_BACKOFF);

  c_lane_report_to_backoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_BACKOFF);

  c_deskew_to_backoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_DESKEW) && voted_q.state == LINK_BACKOFF);

  c_link_up_to_backoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LINK_UP) && voted_q.state == LINK_BACKOFF);

  c_hello_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_HELLO) && voted_q.state == LINK_FAILED);

  c_lane_test_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_TEST) && voted_q.state == LINK_FAILED);

  c_lane_report_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_FAILED);

  c_deskew_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_DESKEW) && voted_q.state == LINK_FAILED);

  c_link_up_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LINK_UP) && voted_q.state == LINK_FAILED);

  c_lane_test_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_TEST) && voted_q.state == LINK_HELLO);

  c_lane_report_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_HELLO);

  c_deskew_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_DESKEW) && voted_q.state == LINK_HELLO);

  c_link_up_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LINK_UP) && voted_q.state == LINK_HELLO);

  c_active_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_ACTIVE) && voted_q.state == LINK_HELLO);

  c_failed_to_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_FAILED) && voted_q.state == LINK_HELLO);

  c_hello_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_HELLO) && voted_q.state == LINK_DISABLED);

  c_lane_test_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_TEST) && voted_q.state == LINK_DISABLED);

  c_lane_report_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_DISABLED);

  c_deskew_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_DESKEW) && voted_q.state == LINK_DISABLED);

  c_link_up_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LINK_UP) && voted_q.state == LINK_DISABLED);

  c_active_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_ACTIVE) && voted_q.state == LINK_DISABLED);

  c_backoff_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_BACKOFF) && voted_q.state == LINK_DISABLED);

  c_failed_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_FAILED) && voted_q.state == LINK_DISABLED);

  c_fail_attempt_1 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(1));

  c_fail_attempt_2 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(2));

  c_fail_attempt_3 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(3));

  c_fail_attempt_4 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(4));

  c_fail_attempt_5 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(5));

  c_fail_attempt_6 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(6));

  c_fail_attempt_7 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(7));

  c_fail_attempt_8 :
  cover property (@(posedge clk) disable iff (!rst_n) step_failed && voted_q.attempt == ATTEMPT_W'(8));

  c_retrain_fail_hello :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_failed && voted_q.session && state_prev_q == 4'(LINK_HELLO));

  c_retrain_fail_lane_test :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_failed && voted_q.session && state_prev_q == 4'(LINK_LANE_TEST));

  c_retrain_fail_lane_report :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_failed && voted_q.session && state_prev_q == 4'(LINK_LANE_REPORT));

  c_retrain_fail_deskew :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_failed && voted_q.session && state_prev_q == 4'(LINK_DESKEW));

  c_retrain_fail_link_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_failed && voted_q.session && state_prev_q == 4'(LINK_LINK_UP));

  c_restart_watchdog_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      fsm_reg_train_attempt && state_prev_q != 4'(LINK_BACKOFF) && voted_q.cause == CAUSE_WATCHDOG &&
      ack_expired_q);

  c_restart_watchdog_rx :
  cover property (@(posedge clk) disable iff (!rst_n)
      fsm_reg_train_attempt && state_prev_q != 4'(LINK_BACKOFF) && voted_q.cause == CAUSE_WATCHDOG &&
      rx_expired_q);

  c_restart_control :
  cover property (@(posedge clk) disable iff (!rst_n)
      fsm_reg_train_attempt && state_prev_q != 4'(LINK_BACKOFF) && voted_q.cause == CAUSE_REGISTER);

  c_restart_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
      fsm_reg_train_attempt && state_prev_q != 4'(LINK_BACKOFF) && voted_q.cause == CAUSE_UNCORRECTABLE);


  c_cut_disable :
  cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && cut_disable_q);

  c_cut_peer_reset :
  cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && cut_peer_reset_q);

  c_cut_peer_loss :
  cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && cut_peer_loss_q);

  c_cut_local_loss :
  cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && cut_local_q);

  c_cut_failed :
  cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && voted_q.state == LINK_FAILED);

  c_retrain_watchdog_counting :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_q == 4'(LINK_ACTIVE) && $past(
      voted_q.ack_timer
  ) != '0 && voted_q.state == LINK_HELLO && voted_q.cause == CAUSE_REGISTER);

  c_repair_one_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_DESKEW &&
      usable_lanes == LANE_COUNT_W'(PHY_LANES - 1));

  c_repair_second_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == 4'(LINK_LANE_REPORT) && voted_q.state == LINK_DESKEW &&
      usable_lanes == LANE_COUNT_W'(DATA_LANES) && repair_lanes_q == LANE_COUNT_W'(PHY_LANES - 1));

  c_repair_third_lane_failed :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      fsm_failed
  ) && usable_lanes < LANE_COUNT_W'(DATA_LANES) && repair_lanes_q == LANE_COUNT_W'(DATA_LANES));

endmodule

bind ptd_link_fsm ptd_link_fsm_chk u_link_fsm_chk (
    .clk                  (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n                (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .copy_rst_n           (rst_n.copy_n),
    .voted_q              (voted_q),
    .state_mismatch       (state_mismatch),
    .fsm_lt_mode          (fsm_lt_mode),
    .lt_fsm_mode          (lt_fsm_mode),
    .fsm_lr_mode          (fsm_lr_mode),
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
    .sb_lf_rx_valid       (sb_lf_rx_valid),
    .sb_lf_rx_msg         (sb_lf_rx_msg),
    .fsm_reg_session      (fsm_reg_session),
    .fsm_reg_link_up      (fsm_reg_link_up),
    .fsm_reg_train_attempt(fsm_reg_train_attempt),
    .fsm_reg_link_failed  (fsm_reg_link_failed),
    .fsm_reg_sb_error     (fsm_reg_sb_error),
    .reg_enable           (reg_enable),
    .rt_fsm_loss          (rt_fsm_loss),
    .rt_fsm_outstanding   (rt_fsm_outstanding),
    .rt_fsm_ack_advance   (rt_fsm_ack_advance),
    .rr_fsm_good_flit     (rr_fsm_good_flit),
    .reg_watchdog         (reg_watchdog)
);
