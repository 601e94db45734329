// counts that one transient on reset tree k of a die adds to the mismatch counters of that die
localparam int TreeCopyCounts = 2;
localparam int TreeUpsetCounts = 2;

// CRC errors, replays and retrains, which a masked transient leaves alone
localparam int TreeSteadyCounts[3] = '{CountCrcErrors, CountReplays, CountRetrains};

// requests to the reset tree injector, which only the reset tree builds hold
bit tree_present = 1'b0;
int tree_die = -1;
int tree_copy = 0;
int tree_offset_ps = 0;
int tree_pulses = 0;
int tree_missed = 0;
bit tree_voted = 1'b0;
int tree_beat = -1;
int tree_kind = 0;
int tree_wait_limit = 0;

task automatic read_mismatch(input int die, output logic [31:0] value[4]);
  for (int copy = 0; copy < 3; copy++) read_count(die, CountTmrMismatch0 + copy, value[copy]);
  read_count(die, CountUpset, value[3]);
endtask

task automatic tree_pulse(input int die, input int copy);
  int prior;
  prior = tree_pulses;
  tree_voted = 1'b0;
  tree_beat = -1;
  tree_copy = copy;
  tree_offset_ps = 500 + int'(rng.draw() % 2500);
  tree_die = die;
  wait (tree_pulses != prior);
endtask

// one-cycle pulses on every reset tree copy of both dies under full traffic
task automatic test_reset_tree();
  int per_tree, order[$], hits[2][3];
  logic [31:0] start[2][4], earlier[4], later[4], value[4], bad, steady[2][3];
  per_tree = 6;
  void'($value$plusargs("tree_pulses=%d", per_tree));
  planned = 30 + 6 * per_tree;
  hits = '{default: 0};
  fault_start();
  allow_bad_flits = 1'b0;
  checks++;
  if (!tree_present) begin
    fail("this build has no reset tree injector");
    return;
  end
  for (int d = 0; d < 2; d++) begin
    read_mismatch(d, start[d]);
    foreach (TreeSteadyCounts[i]) read_count(d, TreeSteadyCounts[i], steady[d][i]);
  end
  for (int n = 0; n < 6 * per_tree; n++) order.push_back(n % 6);
  order.shuffle();

  foreach (order[i]) begin
    int die, copy;
    die  = order[i] / 3;
    copy = order[i] % 3;
    tick(die, 20 + int'(rng.draw() % 300));
    read_mismatch(die, earlier);
    tree_pulse(die, copy);
    hits[die][copy]++;
    tick(die, 8);
    read_mismatch(die, later);
    $display(
        "die %0d: reset tree %0d pulsed at cycle %0d, mismatch counters moved %0d %0d %0d, upset %0d",
        die, copy, cycle, later[0] - earlier[0], later[1] - earlier[1], later[2] - earlier[2],
        later[3] - earlier[3]);
    for (int k = 0; k < 3; k++) begin
      checks++;
      if (later[k] - earlier[k] != (k == copy ? TreeCopyCounts : 0))
        fail($sformatf(
             "die %0d: a pulse on reset tree %0d moved CNT_TMR_MISMATCH%0d by %0d",
             die,
             copy,
             k,
             later[k] - earlier[k]
             ));
    end
    checks++;
    if (later[3] - earlier[3] != TreeUpsetCounts)
      fail($sformatf(
           "die %0d: a pulse on reset tree %0d moved CNT_UPSET by %0d",
           die,
           copy,
           later[3] - earlier[3]
           ));
  end

  checks++;
  if (tree_missed != 0) fail($sformatf("%0d pulses did not reach the reset tree net", tree_missed));
  tick(0, 2000);
  drain_background(150000);
  expect_no_loss();
  for (int d = 0; d < 2; d++) begin
    int total;
    total = hits[d][0] + hits[d][1] + hits[d][2];
    read_mismatch(d, value);
    $display("die %0d: %p pulses per tree, counters %0d %0d %0d, upset %0d", d, hits[d], value[0],
             value[1], value[2], value[3]);
    for (int k = 0; k < 3; k++) begin
      checks++;
      if (value[k] - start[d][k] != 32'(hits[d][k] * TreeCopyCounts))
        fail($sformatf(
             "die %0d: CNT_TMR_MISMATCH%0d moved by %0d for %0d pulses",
             d,
             k,
             value[k] - start[d][k],
             hits[d][k]
             ));
    end
    checks++;
    if (value[3] - start[d][3] != 32'(total * TreeUpsetCounts))
      fail($sformatf(
           "die %0d: CNT_UPSET moved by %0d for %0d pulses", d, value[3] - start[d][3], total));
    read_count(d, CountUncorrectable, bad);
    checks++;
    if (bad != 0) fail($sformatf("die %0d: %0d uncorrectable words counted", d, bad));
    foreach (TreeSteadyCounts[i])
    expect_reg(d, RegCount + 12'(4 * TreeSteadyCounts[i]), '1, steady[d][i], $sformatf(
               "COUNT[%0d] after the pulses", TreeSteadyCounts[i]));
    expect_reg(d, RegErrStatus, 32'h41F, 32'h410, "ERR_STATUS after the pulses");
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
  end
endtask

// flit kinds of the retry transmitter
localparam int KindIdle = 0;
localparam int KindNew = 1;

// targets of the voted net pulses, as {kind, beat}
localparam int VotedTargets[8][2] = '{
    '{KindNew, 0},
    '{KindNew, 1},
    '{KindNew, 2},
    '{KindNew, 3},
    '{KindIdle, 0},
    '{KindIdle, 1},
    '{KindIdle, 2},
    '{KindIdle, 3}
};

// The transmit side of the wire checker never sees the sequence number of a DATA flit that leaves with a bad
// crc, so it reports the flits after it as out of sequence. The receive side checks the sequence instead.
longint tx_bad_allowed[2] = '{0, 0};
longint tx_order_allowed[2] = '{0, 0};

// one stream packet or a short burst from an idle link, with voted_n of the sender pulsed on a chosen beat
task automatic voted_burst(input int die, input int target);
  int prior_pulses, prior_missed, channel, packets;
  longint tx_bad, tx_order, bad, naks, replayed, fresh, trainings[2];
  string what;
  channel = int'(rng.draw() % Streams);
  packets = 1 + int'(rng.draw() % 3);
  what = $sformatf(
      "die %0d: %s beat %0d",
      die,
      VotedTargets[target][0] == KindNew ? "DATA" : "IDLE",
      VotedTargets[target][1]
  );

  tx_bad = tbw_tx_stat(die, TxBad);
  tx_order = tbw_tx_stat(die, TxSeqErrors);
  bad = tbw_stat(die, WireBad);
  naks = tbw_stat(1 - die, WireNak);
  replayed = tbw_stat(die, WireReplayed);
  fresh = tbw_stat(die, WireNew);
  for (int dir = 0; dir < 2; dir++) trainings[dir] = tbw_stat(dir, WireTrainings);

  // arm the injector ahead of the packet
  prior_pulses = tree_pulses;
  prior_missed = tree_missed;
  tree_voted = 1'b1;
  tree_kind = VotedTargets[target][0];
  tree_beat = VotedTargets[target][1];
  tree_wait_limit = 4000;
  tree_offset_ps = 500 + int'(rng.draw() % 2500);
  tree_die = die;

  source_cfg[die][channel].min_bytes = 13'd1;
  source_cfg[die][channel].max_bytes = 13'd600;
  source_cfg[die][channel].valid_percent = 7'd100;
  source_cfg[die][channel].packets = source_cfg[die][channel].packets + 32'(packets);
  wait (tree_pulses != prior_pulses);

  checks++;
  if (tree_missed != prior_missed) fail($sformatf("%s: the pulse missed its beat", what));

  wait_drained(20000);
  tick(die, 300 + int'(rng.draw() % 200));
  bad = tbw_stat(die, WireBad) - bad;
  naks = tbw_stat(1 - die, WireNak) - naks;
  replayed = tbw_stat(die, WireReplayed) - replayed;
  fresh = tbw_stat(die, WireNew) - fresh;
  $display(
      "%s pulsed at cycle %0d, %0d packets on stream %0d, %0d bad flits, %0d NAKs, %0d new, %0d replayed",
      what, cycle, packets, channel, bad, naks, fresh, replayed);

  // The cleared beat and lane word fail the crc of at most two flits and cost one NAK. The receive side counts a
  // resent flit as new when it never saw it good, so the resend shows only in the exact delivery.
  checks++;
  if (bad < 1 || bad > 2) fail($sformatf("%s: %0d bad flits", what, bad));
  checks++;
  if (naks > 1) fail($sformatf("%s: %0d NAKs", what, naks));
  if (VotedTargets[target][0] == KindNew) begin
    checks++;
    if (naks != 1) fail($sformatf("%s: %0d NAKs for a bad DATA flit", what, naks));
  end
  for (int dir = 0; dir < 2; dir++) begin
    checks++;
    if (tbw_stat(dir, WireTrainings) != trainings[dir])
      fail($sformatf("%s: direction %0d retrained", what, dir));
  end
  checks++;
  if (fresh == 0) fail($sformatf("%s: no DATA flit was received", what));

  tx_bad_allowed[die] += tbw_tx_stat(die, TxBad) - tx_bad;
  tx_order_allowed[die] += tbw_tx_stat(die, TxSeqErrors) - tx_order;
endtask

// one-cycle pulses on voted_n of the sending die, on chosen beats of DATA and IDLE flits
task automatic test_voted_pulse();
  int per_die, order[$];
  per_die = 24;
  void'($value$plusargs("voted_pulses=%d", per_die));
  planned = 2 * per_die * 7;
  allow_bad_flits = 1'b1;
  checks++;
  if (!tree_present) begin
    fail("this build has no reset tree injector");
    return;
  end

  release_resets();
  check_identity();
  wait_both_active(40000);
  for (int d = 0; d < 2; d++) enable_loss_irq(d);
  watch_cuts = 1'b1;
  set_sinks(100);
  tick(0, 500);

  for (int n = 0; n < 2 * per_die; n++) order.push_back(n);
  order.shuffle();
  foreach (order[i]) voted_burst(order[i] % 2, order[i] / 2 % 8);

  wait_drained(20000);
  expect_no_loss();
  for (int d = 0; d < 2; d++)
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS after the pulses");
endtask
