// model and wire checker fields
localparam int StreamBeatsReceived = 5;
localparam int FarChecked = 3;
localparam int CutOutstanding = 5;
localparam int FailedAnswered = 6;
localparam int FailedReadWait = 13;
localparam int FailedWriteWait = 14;
localparam int FailedReadWaitId = 15;
localparam int FailedWriteWaitId = 16;
localparam int WirePayloadQwords = 11;
localparam int TxLastSeq = 15;
localparam int TxCorruptedSeq = 16;
localparam int TargetIdle = 4;

// held beats of a paused source
localparam int HeadPacketBeats = 20;
localparam int HeadWait = 256;
localparam int HeadWriteBeats = 6;

int head_cases[9] = '{1, 2, 3, 4, 5, 6, 7, 9, 12};

// The source of die 0 gives the first beats of a 20-beat packet and holds the rest. The held beats must reach
// the far stream output while the source still holds, within a few flit times.
task automatic stream_head(input int channel, input int beats);
  int base, received, waited, got;
  base = int'(source_stat[0][channel].beats);
  received = int'(tbm_stream_count(0, channel, StreamBeatsReceived));
  source_cfg[0][channel].stop_beat = 32'(base + beats);
  source_cfg[0][channel].min_bytes = 13'(HeadPacketBeats * BeatBytes);
  source_cfg[0][channel].max_bytes = 13'(HeadPacketBeats * BeatBytes);
  source_cfg[0][channel].valid_percent = 7'd100;
  source_cfg[0][channel].packets = source_cfg[0][channel].packets + 1;

  waited = 0;
  while (int'(source_stat[0][channel].beats) < base + beats && waited < 200) begin
    tick(0);
    waited++;
  end
  checks++;
  if (int'(source_stat[0][channel].beats) != base + beats)
    fail($sformatf(
         "stream %0d: the source gave %0d beats, want %0d",
         channel,
         int'(source_stat[0][channel].beats) - base,
         beats
         ));

  waited = 0;
  got = 0;
  while (got < beats && waited < HeadWait) begin
    tick(0);
    waited++;
    got = int'(tbm_stream_count(0, channel, StreamBeatsReceived)) - received;
  end
  $display("stream %0d: %0d of %0d held beats delivered within %0d cycles while the source holds",
           channel, got, beats, waited);
  checks++;
  if (got != beats)
    fail($sformatf(
         "stream %0d: %0d of the %0d beats held were delivered in %0d cycles",
         channel,
         got,
         beats,
         HeadWait
         ));
  checks++;
  if (int'(source_stat[0][channel].beats) != base + beats)
    fail($sformatf("stream %0d: the source did not hold", channel));

  source_cfg[0][channel].stop_beat = 0;
  waited = 0;
  while (tbm_axis_pending(
      0, channel
  ) != 0 && waited < 4000) begin
    tick(0, 8);
    waited += 8;
  end
  checks++;
  if (tbm_axis_pending(0, channel) != 0)
    fail($sformatf("stream %0d: the packet did not end after the source went on", channel));
endtask

// A 20-beat write of die 0 whose W beats stop after the first ones. The AW header beat and the W beats held
// must leave on the wire while the master holds the rest: a segment header, the header beat with its
// nonzero length qword and four random qwords for every W beat.
task automatic write_head(input int beats, inout int given);
  longint qwords, sent;
  int waited;
  qwords = tbw_stat(0, WirePayloadQwords);
  manager_cfg[0].w_stop = 32'(given + beats);
  manager_cfg[0].transactions = manager_cfg[0].transactions + 1;
  waited = 0;
  sent = 0;
  while (sent < 2 + 4 * beats && waited < HeadWait) begin
    tick(0);
    waited++;
    sent = tbw_stat(0, WirePayloadQwords) - qwords;
  end
  $display("write with %0d of %0d W beats given: %0d payload qwords sent within %0d cycles", beats,
           HeadPacketBeats, sent, waited);
  checks++;
  if (sent < 2 + 4 * beats)
    fail($sformatf(
         "write with %0d W beats held: %0d payload qwords sent in %0d cycles, want at least %0d",
         beats,
         sent,
         HeadWait,
         2 + 4 * beats
         ));
  given += HeadPacketBeats;
  manager_cfg[0].w_stop = 0;
  waited = 0;
  while (manager_stat[0].completed < manager_stat[0].issued && waited < 4000) begin
    tick(0, 8);
    waited += 8;
  end
  checks++;
  if (manager_stat[0].completed < manager_stat[0].issued)
    fail($sformatf("write with %0d W beats held did not complete", beats));
endtask

task automatic test_pause_head();
  int given;
  planned = 3 * $size(head_cases) + (HasAxi ? 2 * HeadWriteBeats : 0);
  release_resets();
  check_identity();
  wait_both_active(40000);
  set_sinks(100);
  for (int d = 0; d < 2; d++) reg_write(d, RegMaxSegment, 32'd8);
  tick(0, 200);

  foreach (head_cases[i]) stream_head(i % Streams, head_cases[i]);

  // W beats of a write, each case shorter than a whole segment with its header beat
  if (HasAxi) begin
    memory_cfg[1].ready_percent = 7'd100;
    memory_cfg[1].valid_percent = 7'd100;
    memory_cfg[1].max_delay = 8'd4;
    manager_cfg[0].ready_percent = 7'd100;
    manager_cfg[0].valid_percent = 7'd100;
    manager_cfg[0].write_only = 1'b1;
    manager_cfg[0].incr_only = 1'b1;
    manager_cfg[0].incr_len = 8'(HeadPacketBeats - 1);
    manager_cfg[0].incr_size = 3'd5;
    given = 0;
    for (int beats = 1; beats <= HeadWriteBeats; beats++) write_head(beats, given);
  end
  wait_drained(20000);
endtask

// Die 1 is held in reset, so no HELLO is answered and the link of die 0 fails after its last attempt
// without a session. A failed link must answer every request at once, whatever its ID. The master keeps at
// most 8 reads and 8 writes of up to 4 beats open, so a request can find at most 31 others of its kind in
// the port, each with at most 4 response beats ahead of it. Twice that, 256 cycles, also covers the response
// pipeline and bounds the wait from the request, or from a write's last W beat, to its response.
localparam int FailedOpen = 8;
localparam int FailedWaitBound = 256;

task automatic test_failed_requests(input int waiting, input int traffic_cycles);
  bit seen;
  int waited;
  longint far_before;
  longint read_wait, write_wait;
  planned = 12;
  allow_bad_flits = 1'b1;
  rst_n = 2'b00;
  tick(0, 20);
  @(negedge clk_a);
  rst_n[0] = 1'b1;

  manager_cfg[0].id_range = 6'd63;
  manager_cfg[0].valid_percent = 7'd100;
  manager_cfg[0].ready_percent = 7'd100;
  manager_cfg[0].partial_percent = 7'd30;
  manager_cfg[0].max_length_log = 5'd2;
  manager_cfg[0].open_limit = 6'(FailedOpen);
  memory_cfg[1].ready_percent = 7'd100;
  memory_cfg[1].valid_percent = 7'd100;
  memory_cfg[1].max_delay = 8'd4;

  // requests taken while the link trains wait for it
  manager_cfg[0].transactions = 32'(waiting);
  tick(0, 300);
  watch_failed = 1'b1;
  wait_link_state(0, StateFailed, 3 * MaxAttempts * TrainLimit, seen);
  checks++;
  if (!seen) fail("die 0: link not failed with the peer held in reset");
  $display("die 0: link failed at cycle %0d, %0d requests issued, %0d completed", cycle,
           manager_stat[0].issued, manager_stat[0].completed);
  expect_reg(0, RegStatus, 32'h1F, {27'd0, 1'b0, StateFailed}, "STATUS");

  // the waiting requests complete with SLVERR as at a cut
  tbm_cut(0, longint'($time), CutSlack);
  checks++;
  if (tbm_mm_count(0, CutOutstanding) != longint'(waiting))
    fail($sformatf(
         "die 0: %0d requests were waiting for the link, want %0d",
         tbm_mm_count(
             0, CutOutstanding
         ),
         waiting
         ));
  far_before = tbm_mm_count(0, FarChecked);

  // random IDs while failed
  manager_cfg[0].transactions = 32'd1000000;
  tick(0, traffic_cycles);
  manager_cfg[0].transactions = manager_stat[0].issued;
  waited = 0;
  while (manager_stat[0].completed < manager_stat[0].issued && waited < 2000) begin
    tick(0, 8);
    waited += 8;
  end
  read_wait  = longint'(real'(tbm_mm_count(0, FailedReadWait)) / 15.625);
  write_wait = longint'(real'(tbm_mm_count(0, FailedWriteWait)) / 15.625);
  $display(
      "die 0: %0d of %0d requests completed, %0d answered while failed, longest wait %0d cycles for a read of ID %0d, %0d for a write of ID %0d",
      manager_stat[0].completed, manager_stat[0].issued, tbm_mm_count(0, FailedAnswered), read_wait,
      tbm_mm_count(0, FailedReadWaitId), write_wait, tbm_mm_count(0, FailedWriteWaitId));
  checks++;
  if (manager_stat[0].completed < manager_stat[0].issued)
    fail($sformatf(
         "die 0: %0d requests still outstanding %0d cycles after the master stopped",
         manager_stat[0].issued - manager_stat[0].completed,
         waited
         ));
  checks++;
  if (tbm_mm_count(0, FailedAnswered) < 100)
    fail($sformatf("die 0: only %0d requests answered while failed", tbm_mm_count(0, FailedAnswered)
         ));
  checks++;
  if (read_wait > FailedWaitBound || write_wait > FailedWaitBound)
    fail($sformatf(
         "die 0: a read waited %0d cycles and a write %0d for SLVERR, the bound is %0d",
         read_wait,
         write_wait,
         FailedWaitBound
         ));

  // the peer comes out of reset and a session starts, which carries none of the failed requests
  @(negedge clk_b);
  rst_n[1] = 1'b1;
  wait_both_active(40000);
  watch_failed = 1'b0;
  tick(0, 3000);
  checks++;
  if (tbm_mm_count(0, FarChecked) != far_before)
    fail($sformatf(
         "die 1: %0d requests of the failed link reached its manager port",
         tbm_mm_count(
             0, FarChecked
         ) - far_before
         ));

  // new requests go through
  manager_cfg[0].transactions = manager_stat[0].issued + 40;
  wait_drained(5000);
endtask

// An IDLE flit of die 0 is corrupted on the wire, and so is the flit of the peer that follows its NAK. The
// peer NAKs the newest flit and takes the DATA flits that follow, so die 0 sees the NAK and then an
// acknowledge two flits past it while it replays. A case counts when such an acknowledge arrives before the
// replay of the flits outstanding at the NAK could have ended.
localparam int TargetAfterNak = 5;
localparam int IdleCases = 4;
localparam int IdleAttempts = 16;
localparam int AckReach = 16;

task automatic idle_nak(output bit overtaken);
  longint corrupted, naks, replayed;
  int seq, nak_ack, newest, nak_at, last, waited;
  int acks[AckReach+4];
  bit nak_seen;
  overtaken = 1'b0;
  nak_seen = 1'b0;
  nak_ack = -1;
  newest = 0;
  nak_at = 0;
  corrupted = tbw_tx_stat(0, TxCorrupted);
  naks = tbw_stat(1, WireNak);
  tbw_target(0, TargetIdle, 0, 0);
  waited = 0;
  while (tbw_tx_stat(
      0, TxCorrupted
  ) == corrupted && waited < 2000) begin
    tick(0);
    waited++;
  end
  checks++;
  if (tbw_tx_stat(0, TxCorrupted) == corrupted) begin
    tbw_target(0, 0, 0, 0);
    fail("direction 0: no IDLE flit after a new DATA flit");
    return;
  end
  tbw_target(1, TargetAfterNak, 0, 0);
  seq = int'(tbw_tx_stat(0, TxCorruptedSeq));
  replayed = tbw_tx_stat(0, TxReplayed);
  last = seq;
  foreach (acks[k]) acks[k] = int'(tbw_stat(1, WireLastAck));

  for (int t = 0; t < 400; t++) begin
    tick(0);
    for (int k = $size(acks) - 1; k > 0; k--) acks[k] = acks[k-1];
    acks[0] = int'(tbw_stat(1, WireLastAck));
    if (!nak_seen && tbw_stat(1, WireNak) != naks) begin
      nak_seen = 1'b1;
      nak_ack  = int'(tbw_stat(1, WireNakAck));
      newest   = int'(tbw_tx_stat(0, TxNewest));
      nak_at   = t;
    end
    if (nak_seen && nak_ack == seq && ((newest - seq) & 255) >= 3 &&
        t - nak_at <= 4 * ((newest - seq) & 255)) begin
      int ahead;
      ahead = int'((acks[0] - seq) & 255);
      if (ahead >= 2 && ahead < 32) overtaken = 1'b1;
    end

    // Replayed flits come in sequence order after the NAK's. A flit that the acknowledges had covered
    // 16 cycles before it started, time enough to reach the transmitter, must not be replayed.
    if (tbw_tx_stat(0, TxReplayed) != replayed) begin
      int now, covered;
      replayed = tbw_tx_stat(0, TxReplayed);
      now = int'(tbw_tx_stat(0, TxLastSeq));
      covered = acks[AckReach+3];
      checks++;
      if (((now - last) & 255) == 0 || ((now - last) & 255) >= 32)
        fail($sformatf("direction 0: flit %0d replayed after flit %0d, NAK of %0d", now, last, seq
             ));
      checks++;
      if (((covered - now) & 255) < 32)
        fail($sformatf(
             "direction 0: flit %0d replayed after the acknowledge of %0d, NAK of %0d",
             now,
             covered,
             seq
             ));
      last = now;
    end
  end
  tbw_target(1, 0, 0, 0);
  $display(
      "IDLE flit after flit %0d corrupted: NAK of %0d, newest %0d then, %s", seq, nak_ack, newest,
      overtaken ? "acknowledged past the NAK during the replay" : "no acknowledge past the NAK");
endtask

task automatic test_ack_in_replay();
  int overtakes;
  planned = 2 + IdleCases;
  allow_bad_flits = 1'b1;
  release_resets();
  check_identity();
  wait_both_active(40000);
  set_sinks(100);

  // one stream a little below the link rate, so a few IDLE flits lie between runs of DATA flits
  source_cfg[0][0].packets = 1000000;
  source_cfg[0][0].min_bytes = 13'd32;
  source_cfg[0][0].max_bytes = 13'd2048;
  source_cfg[0][0].valid_percent = 7'd60;
  tick(0, 2000);

  overtakes = 0;
  for (int n = 0; n < IdleAttempts && overtakes < IdleCases; n++) begin
    bit overtaken;
    idle_nak(overtaken);
    if (overtaken) overtakes++;
    tick(0, 100 + int'(rng.draw() % 100));
  end
  checks++;
  if (overtakes < IdleCases)
    fail($sformatf(
         "an acknowledge overtook a NAK's replay %0d times in %0d attempts, want %0d",
         overtakes,
         IdleAttempts,
         IdleCases
         ));
  stop_streams();
  wait_drained(20000);
  expect_no_loss();
endtask
