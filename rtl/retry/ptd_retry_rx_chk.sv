module ptd_retry_rx_chk
  import ptd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fsm_cut,
    input logic                   fsm_rr_accept_en,
    input logic                   rr_up_valid,
    input logic [FLIT_BEAT_W-1:0] rr_up_beat_idx,
    input logic                   rr_rt_tx_nak,
    input logic                   rt_rr_nak_sent,
    input logic                   rr_rt_ack_valid,
    input logic                   rr_ta_credit_valid,
    input logic                   rr_fsm_crc_error,
    input logic [      SEQ_W-1:0] last_seq,
    input logic                   pending,
    input logic                   done_q,
    input logic                   done_crc_ok_q,
    input logic                   deliver,
    input logic                   dl_active_q
);

  // sequence numbers delivered in order
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_cut |=> (last_seq == $past(
      last_seq
  )) || (last_seq == $past(
      last_seq
  ) + 1'b1))
  else $error("ptd_retry_rx: last in-order seq moved from %0d to %0d", $past(last_seq), last_seq);

  a_step_delivers :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      fsm_cut
  ) && (last_seq != $past(
      last_seq
  )) |-> $past(
      deliver
  ))
  else $error("ptd_retry_rx: seq advanced without a delivery");

  a_deliver_accept :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> fsm_rr_accept_en)
  else $error("ptd_retry_rx: DATA flit taken while not accepting");

  // payload beats back to back
  a_deliver_idle :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> !dl_active_q)
  else $error("ptd_retry_rx: flit delivered over the previous one");

  a_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n) rr_up_valid && !$past(
      rr_up_valid
  ) |-> (rr_up_beat_idx == '0))
  else $error("ptd_retry_rx: delivery starts at beat %0d", rr_up_beat_idx);

  a_beat_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_up_valid && (rr_up_beat_idx != 2'd3) && !fsm_cut |=>
      rr_up_valid && (rr_up_beat_idx == $past(
      rr_up_beat_idx
  ) + 1'b1))
  else $error("ptd_retry_rx: delivery beats not back to back");

  // nak request
  a_nak_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rt_tx_nak |-> pending)
  else $error("ptd_retry_rx: nak requested without a pending nak");

  a_nak_sent :
  assert property (@(posedge clk) disable iff (!rst_n) rt_rr_nak_sent |-> rr_rt_tx_nak)
  else $error("ptd_retry_rx: nak sent while none was requested");

  a_nak_bad_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_q && !done_crc_ok_q && !pending && !fsm_cut && fsm_rr_accept_en |=> rr_rt_tx_nak && pending)
  else $error("ptd_retry_rx: flit with a bad crc dropped without a nak");

  a_no_nak_when_down :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_rr_accept_en && !pending |=> !pending)
  else $error("ptd_retry_rx: nak raised while the link is down");

  a_bad_crc_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) done_q && !done_crc_ok_q |-> !deliver)
  else $error("ptd_retry_rx: flit with a bad crc delivered");

  a_good_or_bad :
  assert property (@(posedge clk) disable iff (!rst_n) !(rr_rt_ack_valid && rr_fsm_crc_error))
  else $error("ptd_retry_rx: flit both good and bad");

  // counts of the old session never reach the transmitter or the arbiter after a cut
  a_header_in_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rt_ack_valid || rr_ta_credit_valid |-> $past(
      fsm_rr_accept_en
  ) && !$past(
      fsm_cut
  ))
  else $error("ptd_retry_rx: header fields used outside the session");

endmodule

bind ptd_retry_rx ptd_retry_rx_chk u_ptd_retry_rx_chk (
    .clk               (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n             (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .fsm_cut           (fsm_cut),
    .fsm_rr_accept_en  (fsm_rr_accept_en),
    .rr_up_valid       (rr_up_valid),
    .rr_up_beat_idx    (rr_up_beat_idx),
    .rr_rt_tx_nak      (rr_rt_tx_nak),
    .rt_rr_nak_sent    (rt_rr_nak_sent),
    .rr_rt_ack_valid   (rr_rt_ack_valid),
    .rr_ta_credit_valid(rr_ta_credit_valid),
    .rr_fsm_crc_error  (rr_fsm_crc_error),
    .last_seq          (st_q.last_seq),
    .pending           (st_q.pending),
    .done_q            (chk_q.done),
    .done_crc_ok_q     (chk_q.crc_ok),
    .deliver           (deliver),
    .dl_active_q       (dl_q.active)
);
