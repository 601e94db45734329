localparam int CountNakSent = 1;
localparam int CountNakReceived = 2;

// qword of the flit with this sequence number that lies in the given replay bank
function automatic int bank_qword(input int seq, input int bank);
  int lane;
  lane = (bank - seq % ReplaySlots + ReplaySlots) % ReplayBanks;
  // qword 15 of a slot is the flit header, so lane 3 has one row less
  return 4 * int'(rng.draw() % (lane == 3 ? 3 : 4)) + lane;
endfunction

// a flit corrupted on the wire, then an upset of its qword in the chosen bank once the NAK is on its way
task automatic replayed_bank_upset(input int dir, input int bank, input int bits, output bit ok);
  int seq, ack;
  bit done;
  longint naks;
  ok   = 1'b0;
  seq  = next_seq(dir, 3);
  naks = tbw_stat(1 - dir, WireNak);
  corrupt_new(dir, seq, done);
  if (!done) return;
  wait_nak(dir, naks, 2000, ack);
  checks++;
  if (ack != (seq + 255) % 256) begin
    fail($sformatf("direction %0d: NAK of %0d after flit %0d was corrupted", dir, ack, seq));
    return;
  end
  ram_upset(dir, seq, bank_qword(seq, bank), bits, 1'b1);
  ok = 1'b1;
endtask

typedef logic [31:0] count_snapshot_t[2][22];

task automatic read_counts(output count_snapshot_t counts);
  for (int d = 0; d < 2; d++) for (int n = 0; n < 22; n++) read_count(d, n, counts[d][n]);
endtask

task automatic expect_count_step(input count_snapshot_t from_counts,
                                 input count_snapshot_t to_counts, input int die, input int index,
                                 input int step, input string what);
  checks++;
  if (to_counts[die][index] - from_counts[die][index] != 32'(step))
    fail($sformatf(
         "die %0d: %s counter went from %0d to %0d, want %0d more",
         die,
         what,
         from_counts[die][index],
         to_counts[die][index],
         step
         ));
endtask

// A single and then a double error in a replayed word of every replay bank, on each die, under traffic on
// every channel. The scrubber is off, so that the replay is the only reader of an upset word and every
// count is exact.
task automatic test_replay_banks();
  count_snapshot_t start_counts, end_counts;
  planned = 326;
  fault_start();
  for (int d = 0; d < 2; d++) reg_write(d, RegCtrl, 32'h1);

  // a single error is corrected in the one replayed beat that holds it
  for (int bank = 0; bank < ReplayBanks; bank++)
    for (int dir = 0; dir < 2; dir++) begin
      bit ok;
      read_counts(start_counts);
      replayed_bank_upset(dir, bank, 1, ok);
      tick(dir, 600);
      read_counts(end_counts);
      $display("direction %0d: single error in bank %0d of a replayed flit, %0d beat corrected",
               dir, bank,
               end_counts[dir][CountReplayCorrect] - start_counts[dir][CountReplayCorrect]);
      checks++;
      if (!ok) fail($sformatf("direction %0d: no single error made in bank %0d", dir, bank));
      expect_count_step(start_counts, end_counts, dir, CountReplayCorrect, 1, "replay correction");
      expect_count_step(start_counts, end_counts, dir, CountReplays, 1, "replay");
      expect_count_step(start_counts, end_counts, dir, CountNakReceived, 1, "NAK received");
      expect_count_step(start_counts, end_counts, 1 - dir, CountNakSent, 1, "NAK sent");
      expect_count_step(start_counts, end_counts, 1 - dir, CountCrcErrors, 1, "CRC error");
      for (int d = 0; d < 2; d++) begin
        expect_count_step(start_counts, end_counts, d, CountUncorrectable, 0, "uncorrectable word");
        expect_count_step(start_counts, end_counts, d, CountScrubCorrect, 0, "scrub correction");
      end
      expect_count_step(start_counts, end_counts, 1 - dir, CountReplayCorrect, 0,
                        "replay correction");
    end
  expect_no_loss();

  // a double error inverts the CRC of the replayed flit and cuts the session
  for (int bank = 0; bank < ReplayBanks; bank++)
    for (int dir = 0; dir < 2; dir++) begin
      int prior[2];
      longint sessions[2], inverted;
      logic [31:0] lost[2], status[2];
      bit ok;
      loss_snapshot(prior, sessions, lost);
      read_counts(start_counts);
      inverted = tbw_tx_stat(dir, TxInverted);
      replayed_bank_upset(dir, bank, 2, ok);
      checks++;
      if (!ok) fail($sformatf("direction %0d: no double error made in bank %0d", dir, bank));
      expect_loss(prior, sessions, lost, status);
      read_counts(end_counts);
      $display("direction %0d: double error in bank %0d of a replayed flit, %0d uncorrectable", dir,
               bank, end_counts[dir][CountUncorrectable] - start_counts[dir][CountUncorrectable]);
      checks++;
      if (tbw_tx_stat(dir, TxInverted) == inverted)
        fail($sformatf("die %0d: the uncorrectable flit was not sent with its CRC inverted", dir));
      checks++;
      if (!status[dir][ErrUncorrectable] || status[1-dir][ErrUncorrectable])
        fail($sformatf(
             "uncorrectable bits %0d on die %0d and %0d on die %0d for a double error on die %0d",
             status[dir][ErrUncorrectable],
             dir,
             status[1-dir][ErrUncorrectable],
             1 - dir,
             dir
             ));
      expect_count_step(start_counts, end_counts, dir, CountUncorrectable, 1, "uncorrectable word");
      expect_count_step(start_counts, end_counts, 1 - dir, CountUncorrectable, 0,
                        "uncorrectable word");
      for (int d = 0; d < 2; d++)
      expect_count_step(start_counts, end_counts, d, CountReplayCorrect, 0, "replay correction");
      tick(0, 2000);
    end
  drain_background(150000);
  expect_predicted_errors();
endtask
