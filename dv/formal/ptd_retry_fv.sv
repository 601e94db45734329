module ptd_retry_fv
  import ptd_pkg::*;
  import ptd_formal_pkg::*;
#(
    parameter int unsigned SEQ_W        = 3,
    parameter int unsigned REPLAY_SLOTS = 4,
    parameter int unsigned WIRE_DEPTH   = 4,
    parameter int unsigned HEADER_DEPTH = 2,
    parameter bit          CHECK_DATA   = 1'b1,
    parameter bit          CHECK_SEQ    = 1'b1,
    parameter bit          CHECK_FLOW   = 1'b1,
    parameter bit          CRC_MISS     = 1'b0,
    parameter int unsigned COUNT_W      = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    // packer
    input logic                      pk_rt_avail,
    // tracked flits, the bits held from reset
    input logic                      track_start,
    input logic [BEATS_PER_FLIT-1:0] track_first,
    input logic [BEATS_PER_FLIT-1:0] track_second,
    // forward channel choices
    input logic                      wire_drop,
    input logic                      wire_corrupt,
    input logic                      wire_release,
    // reverse channel choices
    input logic [   FLIT_BEAT_W-1:0] header_phase,
    input logic                      ack_lost,
    input logic                      ack_arrives,
    // link state machine and registers, the timeouts held from reset
    input logic                      fsm_rt_resume,
    input logic [       TIMER_W-1:0] reg_rt_replay_timeout,
    input logic [       TIMER_W-1:0] reg_rr_nak_timeout
);

  localparam int unsigned TAIL_W = BEAT_W - HDR_W - CRC_W;
  localparam int unsigned SEQ_LSB = TAIL_W + $bits(flit_type_e) + 1;
  localparam int unsigned FLIGHT_W = $clog2(REPLAY_SLOTS + 1) + 1;
  localparam int unsigned SLOT_W = $clog2(REPLAY_SLOTS);
  localparam int unsigned WIRE_PTR_W = $clog2(WIRE_DEPTH);
  localparam int unsigned HEADER_PTR_W = $clog2(HEADER_DEPTH);
  localparam logic [FLIT_BEAT_W-1:0] LAST_BEAT = FLIT_BEAT_W'(BEATS_PER_FLIT - 1);
  localparam logic [COUNT_W-1:0] WRAP_FLITS = COUNT_W'(2 ** SEQ_W);
  localparam logic [1:0] KIND_REPLAY = 2'd2;

  typedef struct packed {
    logic [BEAT_W-1:0]      beat;
    logic [FLIT_BEAT_W-1:0] idx;
    logic                   bad;
    logic [COUNT_W-1:0]     flit;
  } wire_beat_t;

  typedef struct packed {
    logic [SEQ_W-1:0] ack;
    logic             nak;
  } header_t;

  typedef enum logic [1:0] {
    TRACK_IDLE   = 2'd0,
    TRACK_FIRST  = 2'd1,
    TRACK_SECOND = 2'd2,
    TRACK_DONE   = 2'd3
  } track_e;

  reset_t                          dut_rst_n;
  logic                            started_q = 1'b0;
  logic       [       TIMER_W-1:0] replay_timeout_q;
  logic       [       TIMER_W-1:0] nak_timeout_q;
  logic       [BEATS_PER_FLIT-1:0] track_first_q;
  logic       [BEATS_PER_FLIT-1:0] track_second_q;
  logic       [   FLIT_BEAT_W-1:0] header_phase_q;
  logic                            ack_sent;

  // transmitter side
  logic                            rt_pk_take;
  logic       [   FLIT_BEAT_W-1:0] rt_pk_beat_idx;
  beat_code_t                      pk_rt_payload;
  logic                            pk_rt_data;
  logic       [        BEAT_W-1:0] rt_lt_beat;
  logic                            rt_lt_last;
  logic                            rr_rt_ack_valid;
  logic       [         SEQ_W-1:0] rr_rt_ack;
  logic                            rr_rt_nak;
  logic                            rt_rr_nak_sent;
  logic                            rt_cr_sent;
  logic                            rt_fsm_outstanding;
  logic                            rt_fsm_ack_advance;
  logic                            rt_fsm_loss;
  logic                            rt_reg_replay;
  logic                            rt_reg_nak_received;
  logic                            rt_reg_scrub_correct;
  logic                            rt_reg_uncorrectable;
  logic                            rt_reg_replay_correct;
  logic                            rt_reg_flit_sent;
  logic                            rt_reg_mismatch;

  // receiver side
  logic       [        BEAT_W-1:0] lr_rr_beat;
  logic                            lr_rr_valid;
  logic       [   FLIT_BEAT_W-1:0] lr_rr_beat_idx;
  logic                            lr_rr_bad;
  beat_code_t                      rr_up_payload;
  logic                            rr_up_valid;
  logic       [   FLIT_BEAT_W-1:0] rr_up_beat_idx;
  logic                            rx_ack_valid;
  logic       [         SEQ_W-1:0] rx_ack;
  logic                            rx_nak;
  logic       [         SEQ_W-1:0] rr_rt_tx_ack;
  logic                            rr_rt_tx_nak;
  logic                            rr_ta_credit_valid;
  logic       [          VC_W-1:0] rr_ta_credit_vc;
  logic       [      CREDIT_W-1:0] rr_ta_credit_count;
  logic                            rr_fsm_good_flit;
  logic                            rr_fsm_crc_error;
  logic                            rr_reg_crc_error;
  logic                            rr_reg_nak_sent;
  logic                            rr_reg_flit_received;
  logic                            rr_reg_mismatch;

  // flits handed over and not yet delivered, and the tracked pair on both sides
  logic                            handed;
  logic                            tracking;
  logic                            delivered;
  logic       [      FLIGHT_W-1:0] flight_q;
  track_e                          send_q;
  track_e                          receive_q;
  logic       [      FLIGHT_W-1:0] ahead_q;
  logic                            expect_tracked;
  logic       [        SLOT_W-1:0] write_offset;
  logic                            expected_data;
  beat_code_t                      expected_beat;

  // flits handed over and delivered, counted modulo 2**COUNT_W
  logic       [       COUNT_W-1:0] handed_count_q;
  logic       [       COUNT_W-1:0] delivered_count_q;

  // number of the flit under check at the receiver, and of the next flit it must deliver
  logic       [         SEQ_W-1:0] wire_seq;
  logic       [         SEQ_W-1:0] wire_age;
  logic       [       COUNT_W-1:0] check_flit_q;
  logic       [       COUNT_W-1:0] accepted_q;

  // forward channel, beats in order
  logic       [   FLIT_BEAT_W-1:0] wire_beat_q;
  logic                            drop_seen_q;
  logic                            corrupt_seen_q;
  logic                            invert_q;
  logic                            dropped;
  logic                            flit_bad;
  wire_beat_t                      wire_in;
  wire_beat_t                      wire_q                [  WIRE_DEPTH];
  logic       [    WIRE_PTR_W-1:0] wire_wr_q;
  logic       [    WIRE_PTR_W-1:0] wire_rd_q;
  logic       [      WIRE_PTR_W:0] wire_count_q;
  logic                            wire_push;
  logic                            wire_pop;

  // reverse channel, headers in order
  header_t                         header_q              [HEADER_DEPTH];
  logic       [  HEADER_PTR_W-1:0] header_wr_q;
  logic       [  HEADER_PTR_W-1:0] header_rd_q;
  logic       [    HEADER_PTR_W:0] header_count_q;
  logic                            header_push;
  logic                            header_pop;

  assign dut_rst_n = reset_of(rst_n);

  // start from reset, with the timeouts and the tracked flits held
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      replay_timeout_q <= reg_rt_replay_timeout;
      nak_timeout_q    <= reg_rr_nak_timeout;
      track_first_q    <= track_first;
      track_second_q   <= track_second;
      header_phase_q   <= header_phase;
    end else begin
      header_phase_q <= header_phase_q + 1'b1;
    end
  end

  always_comb begin
    assume (rst_n == started_q);
    if (started_q && rst_n) begin
      assume (reg_rt_replay_timeout == replay_timeout_q);
      assume (reg_rr_nak_timeout == nak_timeout_q);
    end
  end

  // Packer. Every beat carries one data bit in bit 0 of its first qword, held from reset for the
  // tracked flit and the one after it and zero for the others. Tracking starts with any new flit.
  assign handed   = rt_pk_take && (rt_pk_beat_idx == LAST_BEAT);
  assign tracking = (send_q == TRACK_IDLE) && track_start && rt_pk_take && (rt_pk_beat_idx == '0);

  always_comb begin
    pk_rt_data = 1'b0;
    if (tracking || (send_q == TRACK_FIRST)) begin
      pk_rt_data = track_first_q[rt_pk_beat_idx];
    end else if (send_q == TRACK_SECOND) begin
      pk_rt_data = track_second_q[rt_pk_beat_idx];
    end
    pk_rt_payload    = '0;
    pk_rt_payload[0] = {
      ptd_secded_pkg::check_bits(QWORD_W'(pk_rt_data)), QWORD_W'(pk_rt_data)
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_q         <= TRACK_IDLE;
      handed_count_q <= '0;
    end else begin
      if (tracking) begin
        send_q <= TRACK_FIRST;
      end else if (handed && (send_q != TRACK_IDLE) && (send_q != TRACK_DONE)) begin
        send_q <= (send_q == TRACK_FIRST) ? TRACK_SECOND : TRACK_DONE;
      end
      if (handed) begin
        handed_count_q <= handed_count_q + 1'b1;
      end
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

  // Forward channel. A flit can be cut short from any beat to its end, because the lane receiver
  // keeps the beat numbers and never joins the front of one flit to the end of another. A beat
  // that finds the channel full is lost the same way. Any beat can be corrupted, which marks its
  // flit. The beats wait in order until the channel releases them, one a cycle.
  assign dropped = wire_drop || (drop_seen_q && (wire_beat_q != '0)) ||
      ((wire_count_q == (WIRE_PTR_W + 1)'(WIRE_DEPTH)) && !wire_pop);
  assign flit_bad = wire_corrupt || (corrupt_seen_q && (wire_beat_q != '0)) || invert_q;
  assign wire_push = !dropped;
  assign wire_pop = wire_release && (wire_count_q != '0);

  // The last beat also carries the number of the newest flit handed over with the sequence number
  // of its header. This is the flit the transmitter must be sending, because its window is shorter
  // than the sequence space.
  assign wire_seq = rt_lt_beat[SEQ_LSB+:SEQ_W];
  assign wire_age = SEQ_W'(handed_count_q - 1'b1) - wire_seq;

  always_comb begin
    wire_in.beat = rt_lt_beat;
    wire_in.idx  = wire_beat_q;
    wire_in.bad  = flit_bad;
    wire_in.flit = handed_count_q - 1'b1 - COUNT_W'(wire_age);

    // the crc field is free with the crc trees cut, so it is not carried
    if (wire_beat_q == LAST_BEAT) begin
      wire_in.beat[BEAT_W-1-:CRC_W] = '0;
    end

    // a check that must fail: the corruption changes the payload and sequence number unseen
    if (CRC_MISS && wire_corrupt) begin
      wire_in.beat[0] = !rt_lt_beat[0];
      if (wire_beat_q == LAST_BEAT) begin
        wire_in.beat[SEQ_LSB] = !rt_lt_beat[SEQ_LSB];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wire_beat_q    <= '0;
      drop_seen_q    <= 1'b0;
      corrupt_seen_q <= 1'b0;
      invert_q       <= 1'b0;
      wire_wr_q      <= '0;
      wire_rd_q      <= '0;
      wire_count_q   <= '0;
    end else begin
      wire_beat_q    <= wire_beat_q + 1'b1;
      drop_seen_q    <= dropped;
      corrupt_seen_q <= wire_corrupt || (corrupt_seen_q && (wire_beat_q != '0));
      if (u_tx.load_last) begin
        invert_q <= u_tx.crc_invert;
      end
      if (wire_push) begin
        wire_wr_q <= wire_wr_q + 1'b1;
      end
      if (wire_pop) begin
        wire_rd_q <= wire_rd_q + 1'b1;
      end
      wire_count_q <= wire_count_q + wire_push - wire_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && wire_push) begin
      wire_q[wire_wr_q] <= wire_in;
    end
  end

  assign lr_rr_valid    = wire_pop;
  assign lr_rr_beat     = wire_q[wire_rd_q].beat;
  assign lr_rr_beat_idx = wire_q[wire_rd_q].idx;
  assign lr_rr_bad      = wire_q[wire_rd_q].bad;

  // flit numbers at the flit check and at delivery
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_flit_q <= '0;
      accepted_q   <= '0;
    end else begin
      if (u_rx.beat_take && (lr_rr_beat_idx == LAST_BEAT)) begin
        check_flit_q <= wire_q[wire_rd_q].flit;
      end
      if (u_rx.deliver) begin
        accepted_q <= accepted_q + 1'b1;
      end
    end
  end

  // With the crc trees cut free, the flit check passes exactly the flits that reach the receiver
  // whole and unmarked. A corrupted flit always fails, so a marked beat needs no flipped bit.
  always_comb begin
    if (started_q && rst_n && u_rx.beat_take && (lr_rr_beat_idx == LAST_BEAT)) begin
      assume (u_rx.chk_d.crc_ok == (!lr_rr_bad || CRC_MISS));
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
  // of each of its flits, one every four cycles at a phase held from reset. A header can be lost, or fail its crc, which drops it the same way, and
  // one that finds the channel full is lost. Headers arrive in order at ack_arrives.
  assign ack_sent = (header_phase_q == LAST_BEAT);
  assign rt_rr_nak_sent = ack_sent && rr_rt_tx_nak;
  assign header_push = ack_sent && !ack_lost &&
      ((header_count_q != (HEADER_PTR_W + 1)'(HEADER_DEPTH)) || header_pop);
  assign header_pop = ack_arrives && (header_count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_wr_q    <= '0;
      header_rd_q    <= '0;
      header_count_q <= '0;
    end else begin
      if (header_push) begin
        header_wr_q <= header_wr_q + 1'b1;
      end
      if (header_pop) begin
        header_rd_q <= header_rd_q + 1'b1;
      end
      header_count_q <= header_count_q + header_push - header_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && header_push) begin
      header_q[header_wr_q] <= '{ack: rr_rt_tx_ack, nak: rr_rt_tx_nak};
    end
  end

  assign rr_rt_ack_valid = header_pop;
  assign rr_rt_ack       = header_q[header_rd_q].ack;
  assign rr_rt_nak       = header_q[header_rd_q].nak;

  // Delivery. The flits still in flight when tracking starts are delivered first, then the
  // tracked flit and the one after it, beat by beat.
  assign delivered       = rr_up_valid && (rr_up_beat_idx == LAST_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q          <= '0;
      receive_q         <= TRACK_IDLE;
      ahead_q           <= '0;
      delivered_count_q <= '0;
    end else begin
      flight_q <= flight_q + handed - delivered;
      if (tracking) begin
        receive_q <= TRACK_FIRST;
        ahead_q   <= flight_q - delivered;
      end else if (delivered && (receive_q != TRACK_IDLE) && (receive_q != TRACK_DONE)) begin
        if (ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end else begin
          receive_q <= (receive_q == TRACK_FIRST) ? TRACK_SECOND : TRACK_DONE;
        end
      end
      if (delivered) begin
        delivered_count_q <= delivered_count_q + 1'b1;
      end
    end
  end

  assign expect_tracked = rr_up_valid && (ahead_q == '0) &&
      ((receive_q == TRACK_FIRST) || (receive_q == TRACK_SECOND));
  assign expected_data = (receive_q == TRACK_FIRST) ? track_first_q[rr_up_beat_idx] :
      track_second_q[rr_up_beat_idx];

  always_comb begin
    expected_beat = '0;
    expected_beat[0] = {
      ptd_secded_pkg::check_bits(QWORD_W'(expected_data)), QWORD_W'(expected_data)
    };
  end

  // offset of the slot written from the oldest flit not acknowledged
  assign write_offset = SLOT_W'(u_tx.win_q.next_seq) - SLOT_W'(u_tx.win_q.acked + 1'b1);

  always_comb begin
    if (started_q && rst_n) begin
      a_wire_beat : assert (rt_lt_last == (wire_beat_q == LAST_BEAT));
      if (CHECK_DATA) begin
        a_delivered_tracked : assert (!expect_tracked || (rr_up_payload == expected_beat));
      end
      if (CHECK_SEQ) begin
        a_accepted_flit : assert (!u_rx.deliver || (check_flit_q == accepted_q));
      end
      if (CHECK_FLOW) begin
        a_delivered_handed : assert (!delivered || (flight_q != '0));
        a_in_flight : assert (flight_q <= FLIGHT_W'(REPLAY_SLOTS));
      end
      a_no_loss : assert (!rt_fsm_loss);
      a_slot_free : assert (!u_tx.wr_en || (SEQ_W'(write_offset) >= u_tx.outstanding));
      a_read_after_fill : assert (!u_tx.rd_en || u_tx.fill_done);
    end
  end

  // wraps, and naks at a wrap and during a replay
  always_comb begin
    if (started_q && rst_n) begin
      c_first_wrap :
      cover (rr_up_valid && (rr_up_beat_idx == LAST_BEAT) && (delivered_count_q == WRAP_FLITS));
      c_second_wrap :
      cover (rr_up_valid && (rr_up_beat_idx == LAST_BEAT) && (delivered_count_q == 2 * WRAP_FLITS));
      c_nak_at_wrap : cover (u_tx.nak_now && (rr_rt_ack == '1) && (handed_count_q > WRAP_FLITS));
      c_nak_mid_replay :
      cover (u_tx.nak_now && (u_tx.win_q.replay_on || (u_tx.flit_q.kind == KIND_REPLAY)));
    end
  end

endmodule
