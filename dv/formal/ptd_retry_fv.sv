module ptd_retry_fv
  import ptd_pkg::*;
  import ptd_formal_pkg::*;
#(
    parameter int unsigned SEQ_W        = 3,
    parameter int unsigned REPLAY_SLOTS = 4,
    parameter bit          CRC_CUT      = 1'b0,
    parameter bit          REACH        = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    // packer
    input logic               pk_rt_avail,
    // forward channel choices
    input logic               beat_dropped,
    input logic               beat_corrupted,
    input logic [ BEAT_W-1:0] beat_error,
    // reverse channel choices
    input logic               ack_sent,
    input logic               ack_lost,
    input logic               ack_arrives,
    // link state machine and registers
    input logic               fsm_rt_resume,
    input logic [TIMER_W-1:0] reg_rt_replay_timeout,
    input logic [TIMER_W-1:0] reg_rr_nak_timeout
);

  localparam int unsigned SLOT_W = $clog2(REPLAY_SLOTS);
  localparam int unsigned TAG_W = 8;
  localparam logic [FLIT_BEAT_W-1:0] LAST_BEAT = FLIT_BEAT_W'(BEATS_PER_FLIT - 1);

  reset_t                       dut_rst_n;
  logic                         started_q = 1'b0;
  logic       [    TIMER_W-1:0] replay_timeout_q;
  logic       [    TIMER_W-1:0] nak_timeout_q;

  // transmitter side
  logic                         rt_pk_take;
  logic       [FLIT_BEAT_W-1:0] rt_pk_beat_idx;
  beat_code_t                   pk_rt_payload;
  logic       [     BEAT_W-1:0] rt_lt_beat;
  logic                         rt_lt_last;
  logic                         rr_rt_ack_valid;
  logic       [      SEQ_W-1:0] rr_rt_ack;
  logic                         rr_rt_nak;
  logic                         rt_rr_nak_sent;
  logic                         rt_cr_sent;
  logic                         rt_fsm_outstanding;
  logic                         rt_fsm_ack_advance;
  logic                         rt_fsm_loss;
  logic                         rt_reg_replay;
  logic                         rt_reg_nak_received;
  logic                         rt_reg_scrub_correct;
  logic                         rt_reg_uncorrectable;
  logic                         rt_reg_replay_correct;
  logic                         rt_reg_flit_sent;
  logic                         rt_reg_mismatch;

  // receiver side
  logic       [     BEAT_W-1:0] lr_rr_beat;
  logic                         lr_rr_valid;
  logic       [FLIT_BEAT_W-1:0] lr_rr_beat_idx;
  beat_code_t                   rr_up_payload;
  logic                         rr_up_valid;
  logic       [FLIT_BEAT_W-1:0] rr_up_beat_idx;
  logic                         rx_ack_valid;
  logic       [      SEQ_W-1:0] rx_ack;
  logic                         rx_nak;
  logic       [      SEQ_W-1:0] rr_rt_tx_ack;
  logic                         rr_rt_tx_nak;
  logic                         rr_ta_credit_valid;
  logic       [       VC_W-1:0] rr_ta_credit_vc;
  logic       [   CREDIT_W-1:0] rr_ta_credit_count;
  logic                         rr_fsm_good_flit;
  logic                         rr_fsm_crc_error;
  logic                         rr_reg_crc_error;
  logic                         rr_reg_nak_sent;
  logic                         rr_reg_flit_received;
  logic                         rr_reg_mismatch;

  // flits handed over and delivered, counted
  logic       [      TAG_W-1:0] handed_q;
  logic       [      TAG_W-1:0] delivered_q;
  logic       [FLIT_BEAT_W-1:0] wire_beat_q;
  logic       [      TAG_W-1:0] delivered_tag;
  logic       [FLIT_BEAT_W-1:0] delivered_beat;

  // flit on the wire: a beat lost or corrupted, and the crc inverted by the transmitter
  logic                         dropped;
  logic                         drop_seen_q;
  logic                         corrupt_seen_q;
  logic                         invert_q;
  logic                         flit_bad;
  logic                         lr_rr_bad;

  // acknowledge in the reverse channel, newest only
  logic                         ack_valid_q;
  logic       [      SEQ_W-1:0] ack_q;
  logic                         nak_q;

  assign dut_rst_n = reset_of(rst_n);

  // start from reset, with the timeouts held
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      replay_timeout_q <= reg_rt_replay_timeout;
      nak_timeout_q    <= reg_rr_nak_timeout;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q && rst_n) begin
      assume (reg_rt_replay_timeout == replay_timeout_q);
      assume (reg_rr_nak_timeout == nak_timeout_q);
    end
  end

  // packer, the flit count and the beat number in the low bits of the first qword
  always_comb begin
    pk_rt_payload = '0;
    pk_rt_payload[0] = {
      ptd_secded_pkg::check_bits(QWORD_W'({handed_q, rt_pk_beat_idx})),
      QWORD_W'({handed_q, rt_pk_beat_idx})
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else if (rt_pk_take && (rt_pk_beat_idx == LAST_BEAT)) begin
      handed_q <= handed_q + 1'b1;
    end
  end

  ptd_retry_tx #(
      .SEQ_W       (SEQ_W),
      .REPLAY_SLOTS(REPLAY_SLOTS)
  ) u_tx (
      .clk                  (clk),
      .rst_n                (dut_rst_n),
      .pk_rt_avail          (pk_rt_avail),
      .rt_pk_take           (rt_pk_take),
      .rt_pk_beat_idx       (rt_pk_beat_idx),
      .pk_rt_payload        (pk_rt_payload),
      .rt_lt_beat           (rt_lt_beat),
      .rt_lt_last           (rt_lt_last),
      .lt_rt_ready          (1'b1),
      .rr_rt_ack_valid      (rr_rt_ack_valid),
      .rr_rt_ack            (rr_rt_ack),
      .rr_rt_nak            (rr_rt_nak),
      .rr_rt_tx_ack         ('1),
      .rr_rt_tx_nak         (1'b0),
      .rt_rr_nak_sent       (),
      .cr_rt_vc             ('0),
      .cr_rt_count          ('0),
      .rt_cr_sent           (rt_cr_sent),
      .fsm_rt_data_en       (1'b1),
      .fsm_rt_resume        (fsm_rt_resume),
      .fsm_cut              (1'b0),
      .rt_fsm_outstanding   (rt_fsm_outstanding),
      .rt_fsm_ack_advance   (rt_fsm_ack_advance),
      .rt_fsm_loss          (rt_fsm_loss),
      .reg_rt_replay_timeout(reg_rt_replay_timeout),
      .reg_rt_scrub_en      (1'b0),
      .rt_reg_replay        (rt_reg_replay),
      .rt_reg_nak_received  (rt_reg_nak_received),
      .rt_reg_scrub_correct (rt_reg_scrub_correct),
      .rt_reg_uncorrectable (rt_reg_uncorrectable),
      .rt_reg_replay_correct(rt_reg_replay_correct),
      .rt_reg_flit_sent     (rt_reg_flit_sent),
      .rt_reg_mismatch      (rt_reg_mismatch)
  );

  // Forward channel, one cycle late. A beat can have one bit flipped, which the crc always finds.
  // A flit can be cut short, from any beat to its end, because the lane receiver keeps the beat
  // numbers and never joins the front of one flit to the end of another.
  always_comb begin
    if (started_q && rst_n && beat_corrupted) begin
      assume ((beat_error != '0) && ((beat_error & (beat_error - 1'b1)) == '0));
    end
  end

  assign dropped  = beat_dropped || (drop_seen_q && (wire_beat_q != '0));
  assign flit_bad = beat_corrupted || (corrupt_seen_q && (wire_beat_q != '0)) || invert_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wire_beat_q    <= '0;
      drop_seen_q    <= 1'b0;
      corrupt_seen_q <= 1'b0;
      invert_q       <= 1'b0;
      lr_rr_valid    <= 1'b0;
    end else begin
      wire_beat_q    <= wire_beat_q + 1'b1;
      drop_seen_q    <= dropped;
      corrupt_seen_q <= beat_corrupted || (corrupt_seen_q && (wire_beat_q != '0));
      if (u_tx.load_last) begin
        invert_q <= u_tx.crc_invert;
      end
      lr_rr_valid    <= !dropped;
      lr_rr_beat     <= (beat_corrupted && !CRC_CUT) ? rt_lt_beat ^ beat_error : rt_lt_beat;
      lr_rr_beat_idx <= wire_beat_q;
      lr_rr_bad      <= flit_bad;
    end
  end

  // With the crc trees cut free, the flit check passes exactly the flits that reach the receiver
  // whole and unchanged, as CRC-32 does for every single-bit error. The receiver reads nothing of a
  // flit that fails its check, so a corrupted beat is then only marked, not flipped.
  always_comb begin
    if (CRC_CUT && started_q && rst_n && u_rx.beat_take && (lr_rr_beat_idx == LAST_BEAT)) begin
      assume (u_rx.chk_d.crc_ok == !lr_rr_bad);
    end
  end

  ptd_retry_rx #(
      .SEQ_W       (SEQ_W),
      .REPLAY_SLOTS(REPLAY_SLOTS)
  ) u_rx (
      .clk                 (clk),
      .rst_n               (dut_rst_n),
      .lr_rr_beat          (lr_rr_beat),
      .lr_rr_valid         (lr_rr_valid),
      .lr_rr_beat_idx      (lr_rr_beat_idx),
      .rr_up_payload       (rr_up_payload),
      .rr_up_valid         (rr_up_valid),
      .rr_up_beat_idx      (rr_up_beat_idx),
      .rr_rt_ack_valid     (rx_ack_valid),
      .rr_rt_ack           (rx_ack),
      .rr_rt_nak           (rx_nak),
      .rr_rt_tx_ack        (rr_rt_tx_ack),
      .rr_rt_tx_nak        (rr_rt_tx_nak),
      .rt_rr_nak_sent      (rt_rr_nak_sent),
      .rr_ta_credit_valid  (rr_ta_credit_valid),
      .rr_ta_credit_vc     (rr_ta_credit_vc),
      .rr_ta_credit_count  (rr_ta_credit_count),
      .fsm_rr_accept_en    (1'b1),
      .fsm_cut             (1'b0),
      .rr_fsm_good_flit    (rr_fsm_good_flit),
      .rr_fsm_crc_error    (rr_fsm_crc_error),
      .reg_rr_nak_timeout  (reg_rr_nak_timeout),
      .rr_reg_crc_error    (rr_reg_crc_error),
      .rr_reg_nak_sent     (rr_reg_nak_sent),
      .rr_reg_flit_received(rr_reg_flit_received),
      .rr_reg_mismatch     (rr_reg_mismatch)
  );

  // Reverse channel. The peer transmitter takes the acknowledge and nak request into the header
  // of its flit at ack_sent. A header lost or failed on the way is dropped, a newer one replaces
  // one not yet delivered, and one arrives at ack_arrives.
  assign rt_rr_nak_sent = ack_sent && rr_rt_tx_nak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
    end else if (ack_sent) begin
      ack_valid_q <= !ack_lost;
      ack_q       <= rr_rt_tx_ack;
      nak_q       <= rr_rt_tx_nak;
    end else if (ack_arrives) begin
      ack_valid_q <= 1'b0;
    end
  end

  assign rr_rt_ack_valid = ack_valid_q && ack_arrives && !ack_sent;
  assign rr_rt_ack       = ack_q;
  assign rr_rt_nak       = nak_q;

  // delivery, exactly once and in order
  assign delivered_tag   = TAG_W'(rr_up_payload[0][QWORD_W-1:FLIT_BEAT_W]);
  assign delivered_beat  = rr_up_payload[0][FLIT_BEAT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered_q <= '0;
    end else if (rr_up_valid && (rr_up_beat_idx == LAST_BEAT)) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      a_wire_beat : assert (rt_lt_last == (wire_beat_q == LAST_BEAT));
      a_delivered_order :
      assert (!rr_up_valid ||
                                  ((delivered_tag == delivered_q) &&
                                   (delivered_beat == rr_up_beat_idx) &&
                                   (rr_up_payload[0][QWORD_W-1:TAG_W+FLIT_BEAT_W] == '0)));
      a_delivered_handed : assert (TAG_W'(handed_q - delivered_q) <= TAG_W'(REPLAY_SLOTS + 1));
      a_no_loss : assert (!rt_fsm_loss);
      a_slot_free :
      assert (!u_tx.wr_en ||
                            (SEQ_W'(SLOT_W'(u_tx.win_q.next_seq) - SLOT_W'(u_tx.win_q.acked + 1'b1)) >=
                             u_tx.outstanding));
    end
  end

  // One trace with a failed flit check, a nak, a replay, a full window and a delivery after them,
  // found as the counterexample of a task that must fail, because the cover search does not reach
  // that depth in time.
  if (REACH) begin : g_reach
    logic seen_crc_error_q;
    logic seen_nak_q;
    logic seen_replay_q;
    logic seen_full_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen_crc_error_q <= 1'b0;
        seen_nak_q       <= 1'b0;
        seen_replay_q    <= 1'b0;
        seen_full_q      <= 1'b0;
      end else begin
        seen_crc_error_q <= seen_crc_error_q || rr_reg_crc_error;
        seen_nak_q       <= seen_nak_q || rt_reg_nak_received;
        seen_replay_q    <= seen_replay_q || rt_reg_replay;
        seen_full_q      <= seen_full_q || u_tx.occupancy_q.full;
      end
    end

    always_comb begin
      if (started_q && rst_n) begin
        r_all_events :
        assert (!(seen_crc_error_q && seen_nak_q && seen_replay_q && seen_full_q && rr_up_valid));
      end
    end
  end

endmodule
