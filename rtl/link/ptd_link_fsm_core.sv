module ptd_link_fsm_core
  import ptd_pkg::*;
  import ptd_link_fsm_pkg::*;
(
    input link_fsm_state_t voted_state,
    input lane_tx_mode_e lt_fsm_mode,
    input logic lr_fsm_test_done,
    input logic [PHY_LANES-1:0] lr_fsm_good_mask,
    input logic lr_fsm_deskew_done,
    input logic rr_fsm_good_flit,
    input logic rt_fsm_outstanding,
    input logic rt_fsm_ack_advance,
    input logic rt_fsm_loss,
    input logic sb_lf_rx_valid,
    // verilator lint_off UNUSEDSIGNAL
    input sb_msg_t sb_lf_rx_msg,  // crc, cause and attempt are informative only
    // verilator lint_on UNUSEDSIGNAL
    input logic sb_lf_crc_error,
    input logic reg_enable,
    input logic reg_retrain,
    input logic [TIMER_W-1:0] reg_watchdog,
    output link_fsm_state_t next_state
);

  link_fsm_state_t cur;
  link_fsm_state_t nxt;

  logic [2:0] step;
  logic [2:0] msg_step;
  logic msg_is_step;
  logic training;
  logic past_hello;
  logic rx_request;
  logic rx_answer;
  logic msg_expected;
  logic msg_answer;
  logic set_hello;
  logic set_report;
  logic set_deskew;
  logic set_link_up;
  logic own_answered;
  logic notice_clear;
  logic peer_no_session;
  logic peer_loss;
  logic peer_restart;

  logic [TIMER_W-1:0] ack_timer_next;
  logic [TIMER_W-1:0] rx_timer_next;
  logic [TIMER_W-1:0] watchdog_limit;
  logic watchdog_ack;
  logic watchdog_rx;

  logic restart;
  sb_type_e restart_notice;
  logic [3:0] restart_cause;
  logic timeout;
  logic fail;
  logic step_change;
  logic attempt_clear;
  logic fresh_training;
  logic cut_event;
  logic link_up_abort;
  logic tx_mask_usable;

  assign cur = voted_state;
  assign next_state = nxt;

  function automatic logic [TIMER_W-1:0] saturating_inc(input logic [TIMER_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic [ATTEMPT_W-1:0] next_attempt(input logic [ATTEMPT_W-1:0] value);
    return (value >= ATTEMPT_W'(MAX_ATTEMPTS)) ? value : value + 1'b1;
  endfunction

  // message classification
  always_comb begin
    step = step_of(cur.state);
    msg_step = sb_lf_rx_msg.mtype[2:0];
    msg_is_step = sb_lf_rx_msg.mtype inside {SB_HELLO, SB_LANE_REPORT, SB_DESKEW_DONE, SB_LINK_UP};
    training = cur.state inside {LINK_HELLO, LINK_LANE_TEST, LINK_LANE_REPORT, LINK_DESKEW,
                                 LINK_LINK_UP};
    past_hello = cur.state inside {LINK_LANE_TEST, LINK_LANE_REPORT, LINK_DESKEW, LINK_LINK_UP,
                                   LINK_ACTIVE};
    rx_request = sb_lf_rx_valid && !sb_lf_rx_msg.answer && cur.state != LINK_DISABLED;
    rx_answer = sb_lf_rx_valid && sb_lf_rx_msg.answer && cur.state != LINK_DISABLED;
    peer_no_session = sb_lf_rx_valid && cur.state != LINK_DISABLED &&
        sb_lf_rx_msg.mtype == SB_HELLO && !sb_lf_rx_msg.session;

    msg_expected = 1'b0;
    msg_answer = 1'b0;
    set_hello = 1'b0;
    set_report = 1'b0;
    set_deskew = 1'b0;
    set_link_up = 1'b0;
    own_answered = 1'b0;
    notice_clear = 1'b0;
    peer_loss = 1'b0;
    peer_restart = 1'b0;

    if (rx_request) begin
      unique case (sb_lf_rx_msg.mtype)
        SB_HELLO: begin
          msg_expected = 1'b1;
          msg_answer = 1'b1;
          set_hello = 1'b1;
          notice_clear = 1'b1;
          peer_restart = cur.state inside {LINK_DESKEW, LINK_LINK_UP, LINK_ACTIVE, LINK_FAILED};
        end
        SB_LANE_REPORT, SB_DESKEW_DONE, SB_LINK_UP: begin
          // a request of the current or the previous step, because one of the next step can be left over
          // from an earlier attempt
          if ((training || cur.state == LINK_ACTIVE) && (msg_step + 3'd1 >= step) &&
              (msg_step <= step)) begin
            msg_expected = 1'b1;
            msg_answer   = 1'b1;
            set_report   = sb_lf_rx_msg.mtype == SB_LANE_REPORT;
            set_deskew   = sb_lf_rx_msg.mtype == SB_DESKEW_DONE;
            set_link_up  = sb_lf_rx_msg.mtype == SB_LINK_UP;
          end
        end
        SB_RETRAIN, SB_LOSS: begin
          msg_expected = 1'b1;
          msg_answer = 1'b1;
          notice_clear = 1'b1;
          peer_loss = sb_lf_rx_msg.mtype == SB_LOSS;
          peer_restart = past_hello || cur.state == LINK_BACKOFF;
        end
        default: ;
      endcase
    end

    // late answers to repeats of a finished request are dropped quietly
    if (rx_answer) begin
      if (cur.req_valid && sb_lf_rx_msg.mtype == cur.req_type) begin
        msg_expected = 1'b1;
        own_answered = 1'b1;
      end else if (cur.state == LINK_BACKOFF) begin
        msg_expected = 1'b1;
      end else if (msg_is_step && step != STEP_NONE && (msg_step + 3'd1 >= step) &&
                   (msg_step <= step)) begin
        msg_expected = 1'b1;
      end else if (sb_lf_rx_msg.mtype inside {SB_RETRAIN, SB_LOSS} &&
                   cur.state inside {LINK_HELLO, LINK_LANE_TEST}) begin
        msg_expected = 1'b1;
      end else if (sb_lf_rx_msg.mtype == SB_LOSS && cur.state == LINK_FAILED) begin
        msg_expected = 1'b1;
      end
    end
  end

  // watchdog
  // the timers are compared before their increment, against the limit less one, to keep the adder off the
  // path into the restart logic
  always_comb begin
    ack_timer_next = (!rt_fsm_outstanding || rt_fsm_ack_advance) ? '0 :
        saturating_inc(cur.ack_timer);
    rx_timer_next = rr_fsm_good_flit ? '0 : saturating_inc(cur.rx_timer);
    watchdog_limit = reg_watchdog - TIMER_W'(1);
    watchdog_ack = reg_watchdog != '0 && rt_fsm_outstanding && !rt_fsm_ack_advance &&
        cur.ack_timer >= watchdog_limit;
    watchdog_rx = reg_watchdog != '0 && !rr_fsm_good_flit && cur.rx_timer >= watchdog_limit;
  end

  // restarts of the training
  always_comb begin
    restart = 1'b0;
    restart_notice = SB_NONE;
    restart_cause = CAUSE_NONE;
    if (peer_restart) begin
      restart = 1'b1;
    end else if (rt_fsm_loss && cur.session && past_hello) begin
      restart = 1'b1;
      restart_notice = SB_LOSS;
      restart_cause = CAUSE_UNCORRECTABLE;
    end else if (cur.state == LINK_ACTIVE && (watchdog_ack || watchdog_rx)) begin
      restart = 1'b1;
      restart_notice = SB_RETRAIN;
      restart_cause = CAUSE_WATCHDOG;
    end else if (reg_retrain && (training || cur.state inside {LINK_ACTIVE, LINK_BACKOFF})) begin
      restart = 1'b1;
      restart_notice = SB_RETRAIN;
      restart_cause = CAUSE_REGISTER;
    end else if (reg_retrain && cur.state == LINK_FAILED) begin
      restart = 1'b1;
    end else if (peer_no_session && cur.session && past_hello) begin
      restart = 1'b1;
    end
  end

  always_comb begin
    nxt = cur;

    // pulses last one cycle
    nxt.cut = 1'b0;
    nxt.rx_restart = 1'b0;
    nxt.resume = 1'b0;
    nxt.link_up = 1'b0;
    nxt.retrain = 1'b0;
    nxt.lane_repair = 1'b0;
    nxt.train_attempt = 1'b0;
    nxt.sb_error = 1'b0;
    nxt.link_failed = 1'b0;
    nxt.ans_valid = 1'b0;
    nxt.ans_type = SB_NONE;

    nxt.step_timer = saturating_inc(cur.step_timer);
    timeout = cur.step_timer >= step_limit(cur.state) - TIMER_W'(1);
    if (cur.state == LINK_ACTIVE) begin
      nxt.ack_timer = ack_timer_next;
      nxt.rx_timer  = rx_timer_next;
    end else begin
      nxt.ack_timer = '0;
      nxt.rx_timer  = '0;
    end

    // lane adapter results
    if (cur.state == LINK_LANE_TEST && !lr_fsm_test_done) begin
      nxt.test_armed = 1'b1;
    end
    if (training && !lr_fsm_deskew_done) begin
      nxt.deskew_armed = 1'b1;
    end
    if (cur.state inside {LINK_LANE_REPORT, LINK_DESKEW} && cur.rx_mode == LANE_RX_LINK) begin
      if (cur.deskew_armed && lr_fsm_deskew_done) begin
        nxt.deskewed = 1'b1;
      end
      if (cur.deskewed && rr_fsm_good_flit) begin
        nxt.rx_flit_ok = 1'b1;
      end
    end

    // transitions
    fail = 1'b0;
    step_change = 1'b0;
    attempt_clear = 1'b0;
    fresh_training = 1'b0;
    if (!reg_enable) begin
      nxt.state = LINK_DISABLED;
      nxt.step_timer = '0;
      nxt.attempt = '0;
      attempt_clear = 1'b1;
    end else if (restart || cur.state == LINK_DISABLED) begin
      fresh_training = cur.state inside {LINK_DISABLED, LINK_ACTIVE, LINK_FAILED};
      nxt.state = LINK_HELLO;
      nxt.step_timer = '0;
      nxt.attempt = fresh_training ? ATTEMPT_W'(1) : next_attempt(cur.attempt);
      nxt.train_attempt = 1'b1;
      nxt.retrain = cur.state == LINK_ACTIVE;
      attempt_clear = 1'b1;
    end else begin
      unique case (cur.state)
        LINK_HELLO: begin
          if (cur.own_done && cur.peer_hello && !cur.notice && lt_fsm_mode == LANE_TX_ALIGN) begin
            nxt.state = LINK_LANE_TEST;
            nxt.test_armed = 1'b0;
            step_change = 1'b1;
          end else begin
            fail = timeout;
          end
        end
        LINK_LANE_TEST: begin
          if (cur.test_armed && lr_fsm_test_done) begin
            nxt.state   = LINK_LANE_REPORT;
            nxt.rx_mask = lr_fsm_good_mask;
            step_change = 1'b1;
          end else begin
            fail = timeout;
          end
        end
        LINK_LANE_REPORT: begin
          if (cur.own_done && cur.peer_report) begin
            if (!mask_usable(cur.rx_mask) || !mask_usable(cur.tx_mask)) begin
              fail = 1'b1;
            end else begin
              nxt.state   = LINK_DESKEW;
              step_change = 1'b1;
              if (!cur.repair_counted && (mask_repaired(
                      cur.rx_mask[DATA_LANES-1:0]
                  ) || mask_repaired(
                      cur.tx_mask[DATA_LANES-1:0]
                  ))) begin
                nxt.lane_repair = 1'b1;
                nxt.repair_counted = 1'b1;
              end
            end
          end else begin
            fail = timeout;
          end
        end
        LINK_DESKEW: begin
          if (cur.own_done && cur.peer_deskew) begin
            nxt.state   = LINK_LINK_UP;
            step_change = 1'b1;
          end else begin
            fail = timeout;
          end
        end
        LINK_LINK_UP: begin
          if (cur.own_done && cur.peer_link_up) begin
            nxt.state   = LINK_ACTIVE;
            nxt.session = 1'b1;
            nxt.resume  = cur.session;
            nxt.link_up = 1'b1;
            step_change = 1'b1;
          end else begin
            fail = timeout;
          end
        end
        LINK_BACKOFF: begin
          if (timeout) begin
            nxt.state = LINK_HELLO;
            nxt.attempt = next_attempt(cur.attempt);
            nxt.train_attempt = 1'b1;
            step_change = 1'b1;
          end
        end
        LINK_ACTIVE, LINK_FAILED: ;
        default: begin
          nxt.state = LINK_DISABLED;
          attempt_clear = 1'b1;
        end
      endcase

      if (fail) begin
        attempt_clear = 1'b1;
        if (cur.attempt >= ATTEMPT_W'(MAX_ATTEMPTS)) begin
          nxt.state = LINK_FAILED;
          nxt.link_failed = 1'b1;
        end else begin
          nxt.state = LINK_BACKOFF;
        end
      end
      if (step_change || fail) begin
        nxt.step_timer = '0;
      end
    end

    if (fresh_training) begin
      nxt.repair_counted = 1'b0;
    end
    if (step_change || attempt_clear) begin
      nxt.own_done = 1'b0;
    end
    if (attempt_clear) begin
      nxt.peer_hello = 1'b0;
      nxt.peer_report = 1'b0;
      nxt.peer_deskew = 1'b0;
      nxt.peer_link_up = 1'b0;
      nxt.test_armed = 1'b0;
      nxt.deskew_armed = 1'b0;
      nxt.deskewed = 1'b0;
      nxt.rx_flit_ok = 1'b0;
      nxt.notice = restart && restart_notice != SB_NONE;
      nxt.notice_type = restart_notice;
      nxt.cause = restart_cause;
    end

    // a failed link still tells the peer that the session is lost
    if (nxt.link_failed && cur.session) begin
      nxt.notice = 1'b1;
      nxt.notice_type = SB_LOSS;
      nxt.cause = CAUSE_LINK_FAILED;
    end

    // effects of the received message
    if (set_hello && nxt.state != LINK_DISABLED) begin
      nxt.peer_hello = 1'b1;
    end
    // both lane counts are taken ahead of the choice of mask
    tx_mask_usable = mask_usable(cur.tx_mask);
    if (!attempt_clear) begin
      if (set_report) begin
        nxt.peer_report = 1'b1;
        nxt.tx_mask = sb_lf_rx_msg.lane_mask;
        tx_mask_usable = mask_usable(sb_lf_rx_msg.lane_mask);
      end
      if (set_deskew) begin
        nxt.peer_deskew = 1'b1;
      end
      if (set_link_up) begin
        nxt.peer_link_up = 1'b1;
      end
      if (own_answered && !step_change) begin
        if (cur.notice && cur.req_type == cur.notice_type) begin
          nxt.notice = 1'b0;
        end else begin
          nxt.own_done = 1'b1;
        end
      end
      if (notice_clear && nxt.state == LINK_HELLO) begin
        nxt.notice = 1'b0;
      end
    end
    nxt.ans_valid = msg_answer && reg_enable;
    nxt.ans_type = msg_answer ? sb_lf_rx_msg.mtype : SB_NONE;
    nxt.sb_error = cur.state != LINK_DISABLED &&
        ((sb_lf_rx_valid && !msg_expected) || sb_lf_crc_error);

    // session cut
    cut_event = cur.session && (!reg_enable || peer_no_session || peer_loss || rt_fsm_loss ||
                                nxt.state == LINK_FAILED);
    if (cut_event) begin
      nxt.session = 1'b0;
      nxt.cut = 1'b1;
    end

    // DATA taken in a LINK_UP step that ends without a session belongs to no session, so the receive
    // side starts over as at a cut
    link_up_abort = cur.state == LINK_LINK_UP && !cur.session && (!reg_enable || restart || fail);
    if (cut_event || link_up_abort) begin
      nxt.rx_restart = 1'b1;
    end

    // sideband request
    nxt.req_valid = 1'b0;
    nxt.req_type  = SB_NONE;
    unique case (nxt.state)
      LINK_HELLO: begin
        if (nxt.notice) begin
          nxt.req_valid = 1'b1;
          nxt.req_type  = nxt.notice_type;
        end else if (!nxt.own_done && cur.tx_mode == LANE_TX_ALIGN &&
                     lt_fsm_mode == LANE_TX_ALIGN) begin
          nxt.req_valid = 1'b1;
          nxt.req_type  = SB_HELLO;
        end
      end
      LINK_LANE_REPORT: begin
        nxt.req_valid = !nxt.own_done;
        nxt.req_type  = SB_LANE_REPORT;
      end
      LINK_DESKEW: begin
        nxt.req_valid = nxt.rx_flit_ok && !nxt.own_done;
        nxt.req_type  = SB_DESKEW_DONE;
      end
      LINK_LINK_UP: begin
        nxt.req_valid = !nxt.own_done;
        nxt.req_type  = SB_LINK_UP;
      end
      LINK_FAILED: begin
        if (nxt.notice) begin
          nxt.req_valid = 1'b1;
          nxt.req_type  = nxt.notice_type;
        end
      end
      default: ;
    endcase

    // lane modes
    unique case (nxt.state)
      LINK_DISABLED: begin
        nxt.tx_mode = LANE_TX_OFF;
        nxt.rx_mode = LANE_RX_OFF;
      end
      LINK_LANE_TEST: begin
        nxt.tx_mode = LANE_TX_PRBS;
        nxt.rx_mode = LANE_RX_TEST;
      end
      LINK_LANE_REPORT: begin
        nxt.tx_mode = (nxt.peer_report && tx_mask_usable) ? LANE_TX_LINK : LANE_TX_PRBS;
        nxt.rx_mode = LANE_RX_LINK;
      end
      LINK_DESKEW, LINK_LINK_UP, LINK_ACTIVE: begin
        nxt.tx_mode = LANE_TX_LINK;
        nxt.rx_mode = LANE_RX_LINK;
      end
      default: begin
        nxt.tx_mode = LANE_TX_ALIGN;
        nxt.rx_mode = LANE_RX_ALIGN;
      end
    endcase
  end

endmodule
