module ptd_retry_tx
  import ptd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter  int unsigned SEQ_W        = ptd_pkg::SEQ_W,
    parameter  int unsigned REPLAY_SLOTS = ptd_pkg::REPLAY_SLOTS,
    localparam int unsigned SLOT_W       = $clog2(REPLAY_SLOTS)
    // verilator lint_on VARHIDDEN
) (
    input  logic                                 clk,
    input  ptd_pkg::rst_tree_t                   rst_n,
    // packer
    input  logic                                 pk_rt_avail,
    output logic                                 rt_pk_take,
    output logic               [FLIT_BEAT_W-1:0] rt_pk_beat_idx,
    input  beat_code_t                           pk_rt_payload,
    // lane transmitter
    output logic               [     BEAT_W-1:0] rt_lt_beat,
    output logic                                 rt_lt_last,
    input  logic                                 lt_rt_ready,
    // retry receiver
    input  logic                                 rr_rt_ack_valid,
    input  logic               [      SEQ_W-1:0] rr_rt_ack,
    input  logic                                 rr_rt_nak,
    input  logic               [      SEQ_W-1:0] rr_rt_tx_ack,
    input  logic                                 rr_rt_tx_nak,
    output logic                                 rt_rr_nak_sent,
    // credit report
    input  logic               [       VC_W-1:0] cr_rt_vc,
    input  logic               [   CREDIT_W-1:0] cr_rt_count,
    output logic                                 rt_cr_sent,
    // link state machine
    input  logic                                 fsm_rt_data_en,
    input  logic                                 fsm_rt_resume,
    input  logic                                 fsm_cut,
    output logic                                 rt_fsm_outstanding,
    output logic                                 rt_fsm_ack_advance,
    output logic                                 rt_fsm_loss,
    // registers
    input  logic               [    TIMER_W-1:0] reg_rt_replay_timeout,
    input  logic                                 reg_rt_scrub_en,
    output logic                                 rt_reg_replay,
    output logic                                 rt_reg_nak_received,
    output logic                                 rt_reg_scrub_correct,
    output logic                                 rt_reg_uncorrectable,
    output logic                                 rt_reg_replay_correct,
    output logic                                 rt_reg_flit_sent,
    output logic                                 rt_reg_mismatch
);

  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  // crc state after the 32 zero bytes of an idle beat 0, the beat held at reset
  localparam logic [CRC_W-1:0] CRC_IDLE_BEAT0 = 32'hE6F5_AA52;
  localparam int unsigned TAIL_W = BEAT_W - HDR_W - CRC_W;
  localparam logic [FLIT_BEAT_W-1:0] LAST_BEAT = FLIT_BEAT_W'(BEATS_PER_FLIT - 1);

  // flit_hdr_t, with the sequence fields at this unit's width
  typedef struct packed {
    logic [HDR_W-2*SEQ_W-CREDIT_W-VC_W-4:0] reserved;
    logic [CREDIT_W-1:0]                    credit_count;
    logic [VC_W-1:0]                        credit_vc;
    logic [SEQ_W-1:0]                       ack;
    logic [SEQ_W-1:0]                       seq;
    logic                                   nak;
    flit_type_e                             ftype;
  } wire_hdr_t;

  typedef enum logic [1:0] {
    KIND_IDLE   = 2'd0,
    KIND_NEW    = 2'd1,
    KIND_REPLAY = 2'd2
  } flit_kind_e;

  typedef struct packed {
    logic [SEQ_W-1:0] next_seq;
    logic [SEQ_W-1:0] acked;
    logic [SEQ_W-1:0] replay_seq;
    logic [SEQ_W-1:0] flit_seq;
    logic             replay_on;
    logic             restart;
    logic             loss;
  } window_t;

  localparam window_t WINDOW_RESET = '{
      next_seq: '0,
      acked: '1,
      replay_seq: '0,
      flit_seq: '0,
      replay_on: 1'b0,
      restart: 1'b0,
      loss: 1'b0
  };

  typedef struct packed {
    logic [FLIT_BEAT_W-1:0] beat;
    flit_kind_e             kind;
    logic                   kill;
    logic                   bad;
  } flit_state_t;

  localparam flit_state_t FLIT_STATE_RESET = '{
      beat: '0,
      kind: KIND_IDLE,
      kill: 1'b0,
      bad: 1'b0
  };

  typedef struct packed {
    logic             started;
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } prefetch_t;

  typedef struct packed {
    logic busy;
    logic full;
  } occupancy_t;

  typedef struct packed {
    logic ack_advance;
    logic loss;
    logic replay;
    logic scrub_correct;
    logic uncorrectable;
    logic decode_correct;
  } events_t;

  window_t                           win_q;
  window_t                           win_d;
  logic        [                2:0] win_mismatch;
  // verilator lint_off UNUSEDSIGNAL
  logic                              rd_valid;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  flit_state_t                       flit_q;
  flit_state_t                       flit_d;
  logic                              flit_en;
  logic        [                2:0] flit_mismatch;
  prefetch_t                         pf_q;
  prefetch_t                         pf_d;
  logic                              pf_en;
  logic        [                2:0] pf_mismatch;
  logic        [        TIMER_W-1:0] timer_q;
  logic        [        TIMER_W-1:0] timer_d;
  logic        [                2:0] timer_mismatch;
  occupancy_t                        occupancy_q;
  logic                              down_q;
  logic                              down_d;
  logic                              down_last;
  logic        [                2:0] down_mismatch;
  occupancy_t                        occupancy_d;
  logic        [                2:0] occupancy_mismatch;
  events_t                           ev_q;
  events_t                           ev_d;
  logic        [                2:0] ev_mismatch;
  logic                              buffer_mismatch;

  logic        [          CRC_W-1:0] crc_q;
  logic        [         BEAT_W-1:0] out_q;

  logic                              advance;
  logic        [    FLIT_BEAT_W-1:0] load_beat;
  logic                              flit_start;
  // verilator lint_off UNUSEDSIGNAL
  logic        [          SEQ_W-1:0] outstanding;  // upper bits read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic                              window_full;
  logic                              data_allowed;
  logic                              choose_replay;
  logic                              choose_new;
  flit_kind_e                        kind_now;
  logic                              kill_now;
  logic                              load_new;
  logic                              load_replay;
  logic                              load_last;
  logic        [         SLOT_W-1:0] own_slot;
  logic        [         SLOT_W-1:0] oldest_slot;
  beat_code_t                        new_fixed;
  logic        [         BEAT_W-1:0] new_data;
  logic        [         BEAT_W-1:0] replay_data;
  logic        [         BEAT_W-1:0] beat_data;
  logic        [QWORDS_PER_BEAT-1:0] new_single;
  logic        [QWORDS_PER_BEAT-1:0] new_double;
  logic        [QWORDS_PER_BEAT-1:0] replay_single;
  logic        [QWORDS_PER_BEAT-1:0] replay_double;
  logic        [QWORDS_PER_BEAT-1:0] qword_used;
  logic                              beat_single;
  logic                              beat_double;
  logic                              bad_now;
  logic                              invert;
  logic                              cut_last;
  logic                              crc_invert;
  logic                              cleared_q;
  logic                              cleared_last;
  logic                              commit;
  logic                              read_own;
  logic                              prefetch_ok;
  logic                              read_next0;
  logic                              read_next1;
  logic                              flush;

  logic        [          CRC_W-1:0] crc_in;
  logic        [          CRC_W-1:0] crc_beat;
  logic        [          CRC_W-1:0] crc_last;
  wire_hdr_t                         hdr;
  logic        [         BEAT_W-1:0] out_d;

  logic        [          SEQ_W-1:0] ack_offset;
  logic        [                1:0] ack_in_window_by_step;
  logic        [                1:0] ack_below_next_by_step;
  logic        [                1:0] acked_below_next_by_step;
  logic        [                1:0] ack_full_by_step;
  logic        [                1:0] acked_full_by_step;
  logic                              ack_in_window;
  logic                              ack_below_next;
  logic                              acked_below_next;
  logic                              ack_past_replay;
  logic                              ack_moves;
  logic                              nak_now;
  logic                              restart_now;
  logic                              timeout;

  logic                              wr_en;
  logic                              rd_en;
  logic        [         SLOT_W-1:0] rd_slot;
  logic        [    FLIT_BEAT_W-1:0] rd_beat;
  beat_code_t                        rd_data;
  logic        [   REPLAY_SLOTS-1:0] poison;
  logic                              scrub_idle_request;
  logic                              fill_done;
  logic                              scrub_correct;
  logic                              scrub_uncorrectable;

  logic                              nak_received_q;
  logic                              flit_sent_q;

  // window state, triplicated
  ptd_tmr_reg #(
      .WIDTH($bits(window_t)),
      .RESET(WINDOW_RESET)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (win_d),
      .q       (win_q),
      .mismatch(win_mismatch)
  );

  assign advance = lt_rt_ready;
  assign load_beat = flit_q.beat + 1'b1;
  assign flit_start = advance && (flit_q.beat == LAST_BEAT);
  assign load_last = advance && (load_beat == LAST_BEAT);
  assign outstanding = win_q.next_seq - win_q.acked - 1'b1;
  assign window_full = occupancy_q.full;

  // flit choice at beat 0
  // The choice takes the replay pointer as registered, so an acknowledge removes a flit from the replay only
  // from the cycle after it arrives. This keeps the acknowledge compare off the replay ram read.
  assign data_allowed = fsm_rt_data_en && !win_q.loss && !scrub_idle_request && !fsm_cut;
  assign choose_replay = data_allowed && win_q.replay_on && !win_q.restart && pf_q.valid &&
      (pf_q.seq == win_q.replay_seq);
  assign choose_new = data_allowed && !win_q.replay_on && !win_q.restart && pk_rt_avail &&
      !window_full && fill_done;

  always_comb begin
    kind_now = flit_q.kind;
    if (flit_start) begin
      kind_now = choose_replay ? KIND_REPLAY : choose_new ? KIND_NEW : KIND_IDLE;
    end
  end

  assign kill_now    = !flit_start && (flit_q.kill || fsm_cut);
  assign load_new    = advance && (kind_now == KIND_NEW) && !kill_now;
  assign load_replay = advance && (kind_now == KIND_REPLAY) && !kill_now;
  assign own_slot    = flit_start ? win_q.replay_seq[SLOT_W-1:0] : win_q.flit_seq[SLOT_W-1:0];
  assign oldest_slot = win_q.acked[SLOT_W-1:0] + 1'b1;

  // Both sources are decoded in parallel and the corrected data is selected after the decoders,
  // so the flit choice and the decode do not add up ahead of the crc step.
  // A new beat is stored as its corrected code word, so a single error is counted here only and
  // never reaches the replay ram.
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_decode
    ptd_secded_fix u_new_fix (
        .code  (pk_rt_payload[q]),
        .fixed (new_fixed[q]),
        .data  (new_data[q*QWORD_W+:QWORD_W]),
        .single(new_single[q]),
        .double(new_double[q])
    );

    ptd_secded_dec u_replay_dec (
        .code  (rd_data[q]),
        .data  (replay_data[q*QWORD_W+:QWORD_W]),
        .single(replay_single[q]),
        .double(replay_double[q])
    );
  end

  // the top qword of beat 3 is replaced by header and crc, so its code is ignored
  assign qword_used = (load_beat == LAST_BEAT) ? {1'b0, {(QWORDS_PER_BEAT - 1) {1'b1}}} : '1;

  // beat data
  always_comb begin
    beat_data   = '0;
    beat_single = 1'b0;
    beat_double = 1'b0;
    if (load_new) begin
      beat_data   = new_data;
      beat_single = |(new_single & qword_used);
      beat_double = |(new_double & qword_used);
    end else if (load_replay) begin
      beat_data   = replay_data;
      beat_single = |(replay_single & qword_used);
      beat_double = |(replay_double & qword_used);
    end
  end

  assign rt_pk_take = load_new;
  assign rt_pk_beat_idx = load_beat;
  assign wr_en = load_new;

  // replay reads: beats 2 and 3 of the flit in progress, beats 0 and 1 of the next
  assign read_own = load_replay && (load_beat <= 2'd1);
  assign prefetch_ok = win_q.replay_on && !win_q.restart && !win_q.loss && fsm_rt_data_en &&
      !scrub_idle_request && !fsm_cut && fill_done &&
      ((flit_q.kind == KIND_IDLE) || (flit_q.kind == KIND_REPLAY));
  assign read_next0 = advance && (load_beat == 2'd2) && prefetch_ok;
  assign read_next1 = advance && (load_beat == 2'd3) && prefetch_ok && pf_q.started &&
      (pf_q.seq == win_q.replay_seq);
  assign rd_en = read_own || read_next0 || read_next1;
  assign rd_slot = read_own ? own_slot : win_q.replay_seq[SLOT_W-1:0];
  assign rd_beat = read_own ? load_beat + 2'd2 : {1'b0, read_next1};
  assign flush = fsm_cut || (flit_start && !choose_replay && pf_q.started);

  // read-ahead state
  always_comb begin
    pf_d = pf_q;
    if (fsm_cut || flit_start) begin
      pf_d.started = 1'b0;
      pf_d.valid   = 1'b0;
    end else begin
      if (read_next0) begin
        pf_d.started = 1'b1;
        pf_d.seq     = win_q.replay_seq;
      end
      if (read_next1) begin
        pf_d.valid = 1'b1;
      end
    end
  end

  assign pf_en = fsm_cut || flit_start || read_next0 || read_next1;

  ptd_tmr_reg #(
      .WIDTH($bits(prefetch_t))
  ) u_prefetch (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (pf_en),
      .d       (pf_d),
      .q       (pf_q),
      .mismatch(pf_mismatch)
  );

  // uncorrectable word in the flit, or a poisoned slot of a replay
  assign bad_now = (load_new || load_replay) && ((flit_q.bad && !flit_start) || beat_double) ||
      (load_replay && poison[own_slot]);
  assign invert = load_last && bad_now;
  assign commit = load_last && load_new;

  // a cut after beat 0 ends the flit with zero beats and a bad crc, so the peer drops it
  assign cut_last = load_last && kill_now;
  assign down_last = load_last && down_q;
  // A transient on the voted net clears the output beat and running crc to the state of a zero beat 0, which a
  // data flit would carry on with a good crc. Until a flit starts afresh its crc is sent bad, so the peer drops
  // it and it is replayed. Idle payload is zero, so an idle flit is left alone.
  assign cleared_last = load_last && cleared_q && (kind_now != KIND_IDLE);
  assign crc_invert = invert || cut_last || down_last || cleared_last;

  // header
  always_comb begin
    hdr              = '0;
    hdr.ftype        = FLIT_IDLE;
    hdr.seq          = win_q.next_seq - 1'b1;
    hdr.nak          = rr_rt_tx_nak;
    hdr.ack          = rr_rt_tx_ack;
    hdr.credit_vc    = cr_rt_vc;
    hdr.credit_count = cr_rt_count;
    if ((kind_now != KIND_IDLE) && !kill_now) begin
      hdr.ftype = FLIT_DATA;
      hdr.seq   = win_q.flit_seq;
    end
  end

  // crc, one step per beat
  assign crc_in = (load_beat == '0) ? CRC_INIT : crc_q;

  ptd_crc32 #(
      .DATA_W(BEAT_W)
  ) u_crc_beat (
      .crc_in (crc_in),
      .data   (beat_data),
      .crc_out(crc_beat)
  );

  ptd_crc32 #(
      .DATA_W(TAIL_W + HDR_W)
  ) u_crc_last (
      .crc_in (crc_q),
      .data   ({hdr, beat_data[TAIL_W-1:0]}),
      .crc_out(crc_last)
  );

  always_comb begin
    out_d = beat_data;
    if (load_beat == LAST_BEAT) begin
      out_d = {crc_invert ? crc_last : ~crc_last, hdr, beat_data[TAIL_W-1:0]};
    end
  end

  // flit position and kind
  // The lanes stop only at a flit boundary, so a cut while they are stopped finds beat 0 not yet sent. That
  // beat becomes beat 0 of an IDLE flit, which the next flit stream carries with a good crc.
  always_comb begin
    flit_d = flit_q;
    if (advance) begin
      flit_d = '{beat: load_beat, kind: kind_now, kill: kill_now, bad: bad_now};
    end else if (fsm_cut) begin
      flit_d = FLIT_STATE_RESET;
    end
  end

  assign flit_en = advance || fsm_cut;

  ptd_tmr_reg #(
      .WIDTH($bits(flit_state_t)),
      .RESET(FLIT_STATE_RESET)
  ) u_flit (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (flit_en),
      .d       (flit_d),
      .q       (flit_q),
      .mismatch(flit_mismatch)
  );

  // output beat and running crc
  // an upset in either fails the flit crc at the peer and costs a replay, so both stay plain
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      out_q     <= '0;
      crc_q     <= CRC_IDLE_BEAT0;
      cleared_q <= 1'b1;
    end else if (advance) begin
      out_q     <= out_d;
      crc_q     <= crc_beat;
      cleared_q <= cleared_q && (load_beat != '0);
    end else if (fsm_cut) begin
      out_q <= '0;
      crc_q <= CRC_IDLE_BEAT0;
    end
  end

  assign rt_lt_beat = out_q;
  assign rt_lt_last = (flit_q.beat == LAST_BEAT);

  // header side effects
  assign rt_rr_nak_sent = load_last && rr_rt_tx_nak;
  assign rt_cr_sent = load_last;

  // replay timer
  // the timer restarts from the registered event pulses to keep the acknowledge compare off
  // its path, and is held off in the cycle those pulses lag
  assign timeout = (reg_rt_replay_timeout != '0) && (timer_q >= reg_rt_replay_timeout) &&
      !ev_q.ack_advance && !ev_q.replay;

  always_comb begin
    timer_d = timer_q;
    if (fsm_cut || ev_q.ack_advance || ev_q.replay || !occupancy_q.busy || win_q.loss ||
        !fsm_rt_data_en) begin
      timer_d = '0;
    end else if (timer_q != '1) begin
      timer_d = timer_q + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(TIMER_W)
  ) u_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (timer_d),
      .q       (timer_q),
      .mismatch(timer_mismatch)
  );

  // acknowledge compares, made from registered state for next_seq with and without the
  // commit of this cycle, so the late flit boundary and commit only select a result
  always_comb begin
    logic [SEQ_W-1:0] next_seq;

    ack_offset = rr_rt_ack - win_q.acked;
    for (int step = 0; step < 2; step++) begin
      next_seq = win_q.next_seq + SEQ_W'(step);
      ack_in_window_by_step[step] = ack_offset <= SEQ_W'(next_seq - win_q.acked - 1'b1);
      ack_below_next_by_step[step] = rr_rt_ack + 1'b1 != next_seq;
      acked_below_next_by_step[step] = win_q.acked + 1'b1 != next_seq;
      ack_full_by_step[step] = SEQ_W'(next_seq - rr_rt_ack - 1'b1) >= SEQ_W'(REPLAY_SLOTS);
      acked_full_by_step[step] = SEQ_W'(next_seq - win_q.acked - 1'b1) >= SEQ_W'(REPLAY_SLOTS);
    end
  end

  assign ack_in_window    = ack_in_window_by_step[commit];
  assign ack_below_next   = ack_below_next_by_step[commit];
  assign acked_below_next = acked_below_next_by_step[commit];
  assign ack_past_replay  = ack_offset >= SEQ_W'(win_q.replay_seq - win_q.acked);

  // window next state
  always_comb begin
    win_d = win_q;

    if (flit_start) begin
      if (win_q.restart) begin
        win_d.restart   = 1'b0;
        win_d.replay_on = (win_q.replay_seq != win_q.next_seq);
      end else if (choose_replay) begin
        win_d.flit_seq   = win_q.replay_seq;
        win_d.replay_seq = win_q.replay_seq + 1'b1;
        win_d.replay_on  = (win_q.replay_seq + 1'b1 != win_q.next_seq);
      end else if (choose_new) begin
        win_d.flit_seq = win_q.next_seq;
      end
    end

    if (commit) begin
      win_d.next_seq = win_q.next_seq + 1'b1;
    end

    if (invert) begin
      win_d.loss      = 1'b1;
      win_d.replay_on = 1'b0;
      win_d.restart   = 1'b0;
    end

    // acknowledge, within the window only
    // The replay compare uses the registered pointer. When it also covers the flit chosen in this cycle, the
    // acknowledge sets the pointer past that flit all the same.
    ack_moves = rr_rt_ack_valid && ack_in_window && (ack_offset != '0);
    nak_now   = rr_rt_ack_valid && rr_rt_nak && ack_in_window && !win_d.loss && ack_below_next;

    if (ack_moves) begin
      win_d.acked = rr_rt_ack;
      if ((win_d.replay_on || win_d.restart) && ack_past_replay) begin
        win_d.replay_seq = rr_rt_ack + 1'b1;
        win_d.replay_on  = win_d.replay_on && ack_below_next;
      end
    end

    restart_now = nak_now;
    if (nak_now) begin
      win_d.replay_seq = rr_rt_ack + 1'b1;
    end else if ((timeout || fsm_rt_resume) && !win_d.loss &&
                 (ack_moves ? ack_below_next : acked_below_next)) begin
      restart_now      = 1'b1;
      win_d.replay_seq = win_d.acked + 1'b1;
    end
    if (restart_now) begin
      win_d.restart   = 1'b1;
      win_d.replay_on = 1'b0;
    end

    if (fsm_cut) begin
      win_d = WINDOW_RESET;
    end
  end

  // window occupancy flags of the next state, for the flit choice and the watchdog
  always_comb begin
    occupancy_d.busy = ack_moves ? ack_below_next : acked_below_next;
    occupancy_d.full = ack_moves ? ack_full_by_step[commit] : acked_full_by_step[commit];
    if (fsm_cut) begin
      occupancy_d = '0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(occupancy_t))
  ) u_occupancy (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (occupancy_d),
      .q       (occupancy_q),
      .mismatch(occupancy_mismatch)
  );

  // After a cut every flit leaves with a bad crc until the lanes leave the data phase, because the peer can
  // still be in the old session and would take the new session's acknowledge and credit fields. A cut while
  // the lanes are stopped has no such flit.
  assign down_d = lt_rt_ready && (fsm_cut || down_q);

  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_down (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (down_d),
      .q       (down_q),
      .mismatch(down_mismatch)
  );

  ptd_replay_buffer #(
      .REPLAY_SLOTS(REPLAY_SLOTS)
  ) u_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_en              (wr_en),
      .wr_slot            (win_q.next_seq[SLOT_W-1:0]),
      .wr_beat            (load_beat),
      .wr_data            (new_fixed),
      .rd_en              (rd_en),
      .rd_slot            (rd_slot),
      .rd_beat            (rd_beat),
      .rd_flush           (flush),
      .rd_valid           (rd_valid),
      .rd_data            (rd_data),
      .rd_pop             (load_replay),
      .scrub_en           (reg_rt_scrub_en),
      .cut                (fsm_cut),
      .oldest_slot        (oldest_slot),
      .outstanding        (outstanding[SLOT_W:0]),
      .poison             (poison),
      .scrub_idle_request (scrub_idle_request),
      .fill_done          (fill_done),
      .scrub_correct      (scrub_correct),
      .scrub_uncorrectable(scrub_uncorrectable),
      .mismatch           (buffer_mismatch)
  );

  // events that steer state or set sticky bits
  always_comb begin
    ev_d.ack_advance    = ack_moves && !fsm_cut;
    ev_d.loss           = invert;
    ev_d.replay         = restart_now && !fsm_cut;
    ev_d.scrub_correct  = scrub_correct;
    ev_d.uncorrectable  = invert || scrub_uncorrectable;
    ev_d.decode_correct = beat_single;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(events_t))
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ev_d),
      .q       (ev_q),
      .mismatch(ev_mismatch)
  );

  // events that only feed counters
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      nak_received_q <= 1'b0;
      flit_sent_q    <= 1'b0;
    end else begin
      nak_received_q <= rr_rt_ack_valid && rr_rt_nak;
      flit_sent_q    <= load_last;
    end
  end

  assign rt_fsm_outstanding = occupancy_q.busy;
  assign rt_fsm_ack_advance = ev_q.ack_advance;
  assign rt_fsm_loss = ev_q.loss;
  assign rt_reg_replay = ev_q.replay;
  assign rt_reg_nak_received = nak_received_q;
  assign rt_reg_scrub_correct = ev_q.scrub_correct;
  assign rt_reg_uncorrectable = ev_q.uncorrectable;
  assign rt_reg_replay_correct = ev_q.decode_correct;
  assign rt_reg_flit_sent = flit_sent_q;

  assign rt_reg_mismatch = (|win_mismatch) || (|flit_mismatch) || (|pf_mismatch) ||
      (|timer_mismatch) || (|ev_mismatch) || (|occupancy_mismatch) || (|down_mismatch) || buffer_mismatch;

endmodule
