module ptd_retry_tx_chk
  import ptd_pkg::*;
  import ptd_secded_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             fsm_cut,
    input logic                             pk_rt_avail,
    input logic                             rt_pk_take,
    input logic       [    FLIT_BEAT_W-1:0] rt_pk_beat_idx,
    input beat_code_t                       pk_rt_payload,
    input logic                             flit_start,
    input logic       [                1:0] kind_now,
    input logic       [                1:0] kind_q,
    input logic                             kill_q,
    input logic                             kill_now,
    input logic                             load_replay,
    input logic                             load_last,
    input logic                             commit,
    input logic                             invert,
    input logic                             beat_double,
    input logic       [QWORDS_PER_BEAT-1:0] new_double,
    input logic                             bad_q,
    input logic                             crc_invert,
    input logic                             down_q,
    input logic                             advance,
    input logic       [         BEAT_W-1:0] beat_data,
    input logic       [         BEAT_W-1:0] rt_lt_beat,
    input logic                             rt_lt_last,
    input logic                             rt_fsm_loss,
    input logic       [          SEQ_W-1:0] next_seq,
    input logic       [          SEQ_W-1:0] acked,
    input logic       [          SEQ_W-1:0] replay_seq,
    input logic       [          SEQ_W-1:0] flit_seq,
    input logic                             replay_on,
    input logic                             loss,
    input logic       [          SEQ_W-1:0] outstanding,
    input logic                             window_busy,
    input logic                             window_full,
    input logic                             wr_en,
    input beat_code_t                       wr_data,
    input logic                             rd_en,
    input logic       [         SLOT_W-1:0] rd_slot,
    input logic       [    FLIT_BEAT_W-1:0] rd_beat,
    input logic                             rd_valid,
    input logic                             fill_done,
    input logic                             nak_now,
    input logic                             rr_rt_ack_valid,
    input logic       [          SEQ_W-1:0] rr_rt_ack,
    input logic                             timeout,
    input logic                             beat_single,
    input logic       [QWORDS_PER_BEAT-1:0] replay_single,
    input logic       [QWORDS_PER_BEAT-1:0] replay_double,
    input logic       [QWORDS_PER_BEAT-1:0] qword_used,
    input logic       [         SLOT_W-1:0] own_slot
);

  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_REPLAY = 2'd2;
  localparam int unsigned TAIL_W = BEAT_W - HDR_W - CRC_W;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  logic      [         SLOT_W-1:0] write_offset;
  logic                            wire_payload_q;
  flit_hdr_t                       wire_hdr;
  logic      [          CRC_W-1:0] wire_crc_q;
  logic      [          CRC_W-1:0] wire_crc_beat;
  logic      [          CRC_W-1:0] wire_crc_last;
  logic                            wire_crc_good;
  logic      [QWORDS_PER_BEAT-1:0] write_ok;
  logic                            ahead_first_q;
  logic                            ahead_both_q;
  logic      [          SEQ_W-1:0] ahead_seq_q;
  logic      [          SEQ_W-1:0] ack_offset;
  logic                            ack_valid_q;
  logic      [          SEQ_W-1:0] ack_q;
  logic      [          SEQ_W-1:0] ack_base_q;
  logic                            replay_acked;
  logic                            skip_acked;

  assign write_offset = next_seq[SLOT_W-1:0] - (acked[SLOT_W-1:0] + 1'b1);

  // read-ahead of the next replay flit, kept for one flit boundary only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_first_q <= 1'b0;
      ahead_both_q  <= 1'b0;
      ahead_seq_q   <= '0;
    end else if (fsm_cut || flit_start) begin
      ahead_first_q <= 1'b0;
      ahead_both_q  <= 1'b0;
    end else if (rd_en && (rd_beat == 2'd0)) begin
      ahead_first_q <= 1'b1;
      ahead_both_q  <= 1'b0;
      ahead_seq_q   <= replay_seq;
    end else if (rd_en && (rd_beat == 2'd1)) begin
      ahead_both_q <= ahead_first_q && (rd_slot == ahead_seq_q[SLOT_W-1:0]);
    end
  end

  // replay ram write data
  always_comb begin
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      logic valid;
      logic near;
      valid = wr_data[q][CODE_W-1:QWORD_W] == check_bits(wr_data[q][QWORD_W-1:0]);
      near = $countones(wr_data[q] ^ pk_rt_payload[q]) <= 1;
      write_ok[q] = (valid && near) || ((wr_data[q] == pk_rt_payload[q]) && new_double[q]) ||
          ((rt_pk_beat_idx == 2'd3) && (q == QWORDS_PER_BEAT - 1));
    end
  end

  // payload and crc of the flit on the wire
  // The crc is recomputed from the beats as sent, because a voted_n clear of the output beat after its load
  // zeroes the header and crc field on the wire while crc_invert had marked the flit good.
  assign wire_hdr = rt_lt_beat[TAIL_W+:HDR_W];

  ptd_crc32 #(
      .DATA_W(BEAT_W)
  ) u_wire_crc_beat (
      .crc_in (wire_crc_q),
      .data   (rt_lt_beat),
      .crc_out(wire_crc_beat)
  );

  ptd_crc32 #(
      .DATA_W(TAIL_W + HDR_W)
  ) u_wire_crc_last (
      .crc_in (wire_crc_q),
      .data   (rt_lt_beat[TAIL_W+HDR_W-1:0]),
      .crc_out(wire_crc_last)
  );

  assign wire_crc_good = rt_lt_beat[BEAT_W-1-:CRC_W] == ~wire_crc_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_payload_q <= 1'b0;
      wire_crc_q     <= CRC_INIT;
    end else if (advance) begin
      wire_payload_q <= !rt_lt_last && (wire_payload_q || (rt_lt_beat != '0));
      wire_crc_q     <= rt_lt_last ? CRC_INIT : wire_crc_beat;
    end
  end

  // window
  a_window_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SEQ_W'(REPLAY_SLOTS))
  else $error("ptd_retry_tx: %0d flits outstanding", outstanding);

  a_outstanding_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (window_busy == (outstanding != '0)) &&
      (window_full == (outstanding >= SEQ_W'(REPLAY_SLOTS))))
  else $error("ptd_retry_tx: window flags do not match %0d flits outstanding", outstanding);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_en |-> (SEQ_W'(write_offset) >= outstanding))
  else $error("ptd_retry_tx: slot %0d written while unacknowledged", next_seq[SLOT_W-1:0]);

  a_ack_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_cut |=> (SEQ_W'(acked - $past(
      acked
  )) <= $past(
      outstanding
  ) + 1'b1))
  else $error("ptd_retry_tx: acknowledge moved from %0d to %0d", $past(acked), acked);

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) !fsm_cut |=> (next_seq == $past(
      next_seq
  ) + SEQ_W'($past(
      commit
  ))))
  else $error("ptd_retry_tx: next sequence number jumped");

  a_replay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_on |-> (SEQ_W'(replay_seq - acked - 1'b1) < outstanding))
  else $error("ptd_retry_tx: replay pointer %0d outside the window", replay_seq);

  // acknowledge of the previous cycle, within its window
  assign ack_offset = rr_rt_ack - acked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_q       <= '0;
      ack_base_q  <= '0;
    end else begin
      ack_valid_q <= rr_rt_ack_valid && !fsm_cut && (ack_offset <= outstanding + SEQ_W'(commit));
      ack_q       <= rr_rt_ack;
      ack_base_q  <= acked;
    end
  end

  // flit order
  // An acknowledge counts from the cycle after it arrives. The one of the previous cycle is checked on its own,
  // apart from the window update. A skip leaves the pointer on the oldest unacknowledged flit.
  assign replay_acked = (SEQ_W'(replay_seq - acked - 1'b1) >= outstanding) ||
      (ack_valid_q && (SEQ_W'(replay_seq - ack_base_q - 1'b1) < SEQ_W'(ack_q - ack_base_q)));
  assign skip_acked = (replay_seq == acked + 1'b1) && (SEQ_W'(flit_seq - acked - 1'b1) >= outstanding);

  a_replay_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    flit_start && (kind_now == KIND_REPLAY) |->
      (kind_q == KIND_IDLE) ||
      ((kind_q == KIND_REPLAY) && !kill_q && ((replay_seq == flit_seq + 1'b1) || skip_acked)))
  else $error("ptd_retry_tx: replay of %0d out of order after %0d", replay_seq, flit_seq);

  a_replay_unacknowledged :
  assert property (@(posedge clk) disable iff (!rst_n)
    flit_start && (kind_now == KIND_REPLAY) |-> !replay_acked)
  else $error("ptd_retry_tx: replay of %0d, which is acknowledged", replay_seq);

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    flit_start && (kind_now == KIND_REPLAY) |-> ahead_both_q && (ahead_seq_q == replay_seq))
  else $error("ptd_retry_tx: replay of %0d without its first two beats read ahead", replay_seq);

  a_no_data_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    flit_start && loss |-> (kind_now == KIND_IDLE))
  else $error("ptd_retry_tx: DATA flit after a loss");

  a_write_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> &write_ok)
  else $error("ptd_retry_tx: beat %0d written to the replay ram uncorrected", rt_pk_beat_idx);

  a_new_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> fill_done)
  else $error("ptd_retry_tx: flit written before the initial fill");

  // idle payload
  a_idle_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && ((kind_now == KIND_IDLE) || kill_now) |-> (beat_data == '0))
  else $error("ptd_retry_tx: payload in a beat of an IDLE or cut flit");

  a_idle_flit_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && rt_lt_last && (wire_hdr.ftype == FLIT_IDLE) && wire_crc_good |->
      !wire_payload_q && (rt_lt_beat[TAIL_W-1:0] == '0))
  else $error("ptd_retry_tx: IDLE flit with a good crc and a non-zero payload");

  // the lane pauses only at a flit boundary, so a loaded last beat is always sent before a cut
  a_stall_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(advance) |-> $past(rt_lt_last))
  else $error("ptd_retry_tx: lane paused in the middle of a flit");

  a_cut_flit_invert :
  assert property (@(posedge clk) disable iff (!rst_n) load_last && kill_now |-> crc_invert)
  else $error("ptd_retry_tx: flit cut after its first beat sent with a good crc");

  a_down_invert :
  assert property (@(posedge clk) disable iff (!rst_n) load_last && down_q |-> crc_invert)
  else $error("ptd_retry_tx: good flit sent between a cut and the end of the data phase");

  // the beat 0 held while the lanes are stopped never carries a cut into the next flit stream
  a_cut_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !advance && fsm_cut |=> (kind_q == KIND_IDLE) && !kill_q && !bad_q && !down_q && (rt_lt_beat == '0))
  else $error("ptd_retry_tx: flit held at a cut while the lanes stop is not an IDLE flit");

  // crc inverted only with a loss
  a_invert_loss :
  assert property (@(posedge clk) disable iff (!rst_n) invert |=> rt_fsm_loss)
  else $error("ptd_retry_tx: inverted crc without a loss pulse");

  // an uncorrectable word in any beat of a flit ends in an inverted crc
  a_double_marks_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && beat_double && !load_last && !fsm_cut |=> bad_q)
  else $error("ptd_retry_tx: uncorrectable word not marked on its flit");

  a_double_invert :
  assert property (@(posedge clk) disable iff (!rst_n) load_last && beat_double |-> invert)
  else $error("ptd_retry_tx: uncorrectable word in the last beat sent with a good crc");

  a_loss_invert :
  assert property (@(posedge clk) disable iff (!rst_n) rt_fsm_loss |-> $past(invert))
  else $error("ptd_retry_tx: loss pulse without an inverted crc");

  // packer and replay read handshakes
  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_pk_take && (rt_pk_beat_idx == '0) |-> pk_rt_avail)
  else $error("ptd_retry_tx: flit taken without pk_rt_avail");

  a_replay_data :
  assert property (@(posedge clk) disable iff (!rst_n) load_replay |-> rd_valid)
  else $error("ptd_retry_tx: replay beat not read in time");

  a_write_or_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en))
  else $error("ptd_retry_tx: new-flit write and replay read together");

  // cover points
  logic [SLOT_W-1:0] nak_slot;

  assign nak_slot = rr_rt_ack[SLOT_W-1:0];

  c_nak_slot_0 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(0));

  c_nak_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(1));

  c_nak_slot_2 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(2));

  c_nak_slot_3 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(3));

  c_nak_slot_4 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(4));

  c_nak_slot_5 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(5));

  c_nak_slot_6 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(6));

  c_nak_slot_7 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(7));

  c_nak_slot_8 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(8));

  c_nak_slot_9 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(9));

  c_nak_slot_10 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(10));

  c_nak_slot_11 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(11));

  c_nak_slot_12 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(12));

  c_nak_slot_13 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(13));

  c_nak_slot_14 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(14));

  c_nak_slot_15 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(15));

  c_nak_slot_16 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(16));

  c_nak_slot_17 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(17));

  c_nak_slot_18 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(18));

  c_nak_slot_19 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(19));

  c_nak_slot_20 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(20));

  c_nak_slot_21 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(21));

  c_nak_slot_22 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(22));

  c_nak_slot_23 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(23));

  c_nak_slot_24 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(24));

  c_nak_slot_25 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(25));

  c_nak_slot_26 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(26));

  c_nak_slot_27 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(27));

  c_nak_slot_28 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(28));

  c_nak_slot_29 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(29));

  c_nak_slot_30 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(30));

  c_nak_slot_31 :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && nak_slot == SLOT_W'(31));

  c_nak_replay_beat_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_now && kind_q == KIND_REPLAY && rd_beat == FLIT_BEAT_W'(0));

  c_nak_replay_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_now && kind_q == KIND_REPLAY && rd_beat == FLIT_BEAT_W'(1));

  c_nak_replay_beat_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_now && kind_q == KIND_REPLAY && rd_beat == FLIT_BEAT_W'(2));

  c_nak_replay_beat_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_now && kind_q == KIND_REPLAY && rd_beat == FLIT_BEAT_W'(3));

  // the replay of a NAK of flit 255 starts at sequence 0
  c_nak_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && rr_rt_ack == '1);

  c_nak_across_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && next_seq <= rr_rt_ack);

  c_nak_during_replay :
  cover property (@(posedge clk) disable iff (!rst_n) nak_now && (replay_on || kind_q == KIND_REPLAY));

  c_replay_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      flit_start && kind_now == KIND_REPLAY && kind_q == KIND_REPLAY && replay_seq != flit_seq + 1'b1);

  c_cut_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) !advance && fsm_cut);

  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) window_full);

  c_replay_timeout_full :
  cover property (@(posedge clk) disable iff (!rst_n) timeout && window_full);

  c_replay_single :
  cover property (@(posedge clk) disable iff (!rst_n) load_replay && beat_single);

  c_replay_double :
  cover property (@(posedge clk) disable iff (!rst_n) load_replay && beat_double);

  // banks of the replayed qwords, qword k of slot s sits in bank (k + s) mod 4
  logic [REPLAY_BANKS-1:0] replay_single_bank;
  logic [REPLAY_BANKS-1:0] replay_double_bank;

  always_comb begin
    replay_single_bank = '0;
    replay_double_bank = '0;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      if (load_replay && qword_used[q]) begin
        replay_single_bank[2'(q)+own_slot[1:0]] |= replay_single[q];
        replay_double_bank[2'(q)+own_slot[1:0]] |= replay_double[q];
      end
    end
  end

  c_replay_single_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_single_bank[0]);

  c_replay_single_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_single_bank[1]);

  c_replay_single_bank2 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_single_bank[2]);

  c_replay_single_bank3 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_single_bank[3]);

  c_replay_double_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_double_bank[0]);

  c_replay_double_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_double_bank[1]);

  c_replay_double_bank2 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_double_bank[2]);

  c_replay_double_bank3 :
  cover property (@(posedge clk) disable iff (!rst_n) replay_double_bank[3]);

  c_loss_replay :
  cover property (@(posedge clk) disable iff (!rst_n) rt_fsm_loss);

endmodule

bind ptd_retry_tx ptd_retry_tx_chk u_ptd_retry_tx_chk (
    .clk            (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n          (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .fsm_cut        (fsm_cut),
    .pk_rt_avail    (pk_rt_avail),
    .rt_pk_take     (rt_pk_take),
    .rt_pk_beat_idx (rt_pk_beat_idx),
    .pk_rt_payload  (pk_rt_payload),
    .flit_start     (flit_start),
    .kind_now       (kind_now),
    .kind_q         (flit_q.kind),
    .kill_q         (flit_q.kill),
    .kill_now       (kill_now),
    .load_replay    (load_replay),
    .load_last      (load_last),
    .commit         (commit),
    .invert         (invert),
    .beat_double    (beat_double),
    .new_double     (new_double),
    .bad_q          (flit_q.bad),
    .crc_invert     (crc_invert),
    .down_q         (down_q),
    .advance        (advance),
    .beat_data      (beat_data),
    .rt_lt_beat     (rt_lt_beat),
    .rt_lt_last     (rt_lt_last),
    .rt_fsm_loss    (rt_fsm_loss),
    .next_seq       (win_q.next_seq),
    .acked          (win_q.acked),
    .replay_seq     (win_q.replay_seq),
    .flit_seq       (win_q.flit_seq),
    .replay_on      (win_q.replay_on),
    .loss           (win_q.loss),
    .outstanding    (outstanding),
    .window_busy    (occupancy_q.busy),
    .window_full    (occupancy_q.full),
    .wr_en          (wr_en),
    .wr_data        (u_buffer.wr_data),
    .rd_en          (rd_en),
    .rd_slot        (rd_slot),
    .rd_beat        (rd_beat),
    .rd_valid       (rd_valid),
    .fill_done      (fill_done),
    .nak_now        (nak_now),
    .rr_rt_ack_valid(rr_rt_ack_valid),
    .rr_rt_ack      (rr_rt_ack),
    .timeout        (timeout),
    .beat_single    (beat_single),
    .replay_single  (replay_single),
    .replay_double  (replay_double),
    .qword_used     (qword_used),
    .own_slot       (own_slot)
);
