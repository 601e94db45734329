random_source rng_payload;
int payload_hits[2][32];
int payload_expected[2][2];

function automatic int least_payload_hits(input int die);
  int least;
  least = payload_hits[die][0];
  for (int s = 1; s < u_payload.Sites; s++)
  if (payload_hits[die][s] < least) least = payload_hits[die][s];
  return least;
endfunction

// Waits on falling edges for a live site of the die, preferring the sites hit least. A site hit more
// than the least is taken only after the rarer ones have had a chance to come up.
task automatic pick_payload_site(input int die, input int patience, output int site);
  int least, best, start;
  site = -1;
  for (int waited = 0; waited < 4 * patience && site < 0; waited++) begin
    if (die == 0) @(negedge clk_a);
    else @(negedge clk_b);
    least = least_payload_hits(die);
    best  = -1;
    start = int'(rng_payload.draw() % u_payload.Sites);
    for (int k = 0; k < u_payload.Sites; k++) begin
      int s;
      s = (start + k) % u_payload.Sites;
      if (u_payload.live[die][s] === 1'b1 &&
          (best < 0 || payload_hits[die][s] < payload_hits[die][best]))
        best = s;
    end
    if (best >= 0 && (payload_hits[die][best] == least || waited >= patience)) site = best;
  end
endtask

// one flip, which the counter of its site must count exactly once and the other counter not at all
task automatic payload_flip(input int die, input int limit);
  logic [31:0] old_count[2], new_count[2];
  int site, slot, waited;
  read_count(die, CountReplayCorrect, old_count[0]);
  read_count(die, CountBufferCorrect, old_count[1]);
  pick_payload_site(die, 300, site);
  if (site < 0) return;
  u_payload.flip(die, site, rng_payload.draw(), rng_payload.draw());
  payload_hits[die][site]++;
  slot = u_payload.site_counter(site) == CountReplayCorrect ? 0 : 1;
  payload_expected[die][slot]++;

  waited = 0;
  new_count = old_count;
  while (new_count[slot] == old_count[slot] && waited < limit) begin
    tick(die, 8);
    waited += 11;
    read_count(die, slot == 0 ? CountReplayCorrect : CountBufferCorrect, new_count[slot]);
  end
  read_count(die, slot == 0 ? CountBufferCorrect : CountReplayCorrect, new_count[1-slot]);
  checks++;
  if (new_count[slot] != old_count[slot] + 1 || new_count[1-slot] != old_count[1-slot])
    fail($sformatf(
         "die %0d: flip in %s at cycle %0d, CNT_REPLAY_CORRECT %0d to %0d, CNT_BUFFER_CORRECT %0d to %0d",
         die,
         u_payload.site_name(
             site
         ),
         cycle,
         old_count[0],
         new_count[0],
         old_count[1],
         new_count[1]
         ));
endtask

task automatic test_payload();
  int least, limit, flips;
  longint sessions[2], start;
  logic [31:0] base[2][22];
  logic [31:0] errors;
  least = 20;
  limit = 120000;
  void'($value$plusargs("least_flips=%d", least));
  void'($value$plusargs("flip_cycles=%d", limit));
  rng_payload = new(6, 9);
  planned = 2 * u_payload.Sites * (least + 1) + 30;
  release_resets();
  check_identity();
  wait_both_active(40000);

  // clean start, only the session-lost interrupt enabled so that a cut is seen
  for (int d = 0; d < 2; d++) begin
    enable_loss_irq(d);
    for (int k = 0; k < 22; k++) read_count(d, k, base[d][k]);
    expect_reg(d, count_addr(CountUncorrectable), '1, 0, "CNT_UNCORRECTABLE before the flips");
  end
  watch_cuts = 1'b1;
  start_background();
  tick(0, 2000);
  for (int dir = 0; dir < 2; dir++) sessions[dir] = tbw_tx_stat(dir, TxSessions);

  // one flip in flight at a time, the dies in turn
  start = cycle;
  flips = 0;
  while ((least_payload_hits(
      0
  ) < least || least_payload_hits(
      1
  ) < least) && cycle - start < limit) begin
    payload_flip(flips % 2, 20000);
    flips++;
  end
  $display("%0d flips from cycle %0d to %0d", flips, start, cycle);
  drain_background(200000);

  // flips per site
  for (int s = 0; s < u_payload.Sites; s++) begin
    $display("%s: %0d and %0d flips", u_payload.site_name(s), payload_hits[0][s],
             payload_hits[1][s]);
    for (int d = 0; d < 2; d++) begin
      checks++;
      if (payload_hits[d][s] < least)
        fail($sformatf(
             "die %0d: %0d flips in %s, %0d wanted",
             d,
             payload_hits[d][s],
             u_payload.site_name(
                 s
             ),
             least
             ));
    end
  end

  // counters and sticky bits
  for (int d = 0; d < 2; d++) begin
    $display("die %0d: %0d flips before the retry transmitter, %0d after it", d,
             payload_expected[d][0], payload_expected[d][1]);
    expect_reg(d, count_addr(CountReplayCorrect), '1,
               base[d][CountReplayCorrect] + 32'(payload_expected[d][0]), "CNT_REPLAY_CORRECT");
    expect_reg(d, count_addr(CountBufferCorrect), '1,
               base[d][CountBufferCorrect] + 32'(payload_expected[d][1]), "CNT_BUFFER_CORRECT");
    expect_reg(d, count_addr(CountUncorrectable), '1, 0, "CNT_UNCORRECTABLE");
    expect_reg(d, count_addr(CountScrubCorrect), '1, base[d][CountScrubCorrect],
               "CNT_SCRUB_CORRECT");
    expect_reg(d, count_addr(CountCrcErrors), '1, base[d][CountCrcErrors], "CNT_CRC_ERROR");
    expect_reg(d, count_addr(CountReplays), '1, base[d][CountReplays], "CNT_REPLAY");
    expect_reg(d, count_addr(CountRetrains), '1, base[d][CountRetrains], "CNT_RETRAIN");
    expect_reg(d, count_addr(CountUpset), '1, base[d][CountUpset], "CNT_UPSET");
    for (int c = 0; c < 4; c++)
    expect_reg(d, count_addr(CountLoss0 + c), '1, base[d][CountLoss0+c], $sformatf(
               "loss counter of channel %0d", c));
    errors = '0;
    errors[ErrCorrected] = 1'b1;
    expect_reg(d, RegErrStatus,
               32'(1 << ErrSessionLost | 1 << ErrLinkFailed | 1 << ErrUncorrectable |
                 1 << ErrCrc | 1 << ErrTmr | 1 << ErrSideband | 1 << ErrRetrain |
                 1 << ErrCorrected | 1 << ErrUpset),
               errors, "ERR_STATUS");
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
  end
  expect_no_loss();
  for (int dir = 0; dir < 2; dir++) begin
    checks++;
    if (tbw_tx_stat(dir, TxSessions) != sessions[dir])
      fail($sformatf("direction %0d: the session was cut", dir));
  end
endtask

// Two stream outputs hold a word each with one flipped bit while their sinks are held off. Both sinks
// take them in the same cycle, so two bridges correct in one cycle and the counter must add two.
task automatic test_payload_pair();
  int rounds, done, receiver;
  int site[2];
  logic [31:0] count_before, count_after;
  logic [31:0] uncorrectable;
  rounds = 8;
  void'($value$plusargs("pairs=%d", rounds));
  rng_payload = new(11, 3);
  planned = 4 * rounds + 1;
  site[0] = u_payload.SiteStream + u_payload.StreamRxOut;
  site[1] = u_payload.SiteStream + 4 + u_payload.StreamRxOut;
  release_resets();
  check_identity();
  wait_both_active(40000);
  set_sinks(100);
  start_streams(3, 1000000, 64, 4096, 100);
  tick(0, 2000);

  done = 0;
  for (int round = 0; round < rounds; round++) begin
    int prior, waited;
    receiver = round % 2;
    read_count(receiver, CountBufferCorrect, count_before);
    read_count(receiver, CountUncorrectable, uncorrectable);
    prior = u_payload.paired_corrections[receiver];
    sink_cfg[receiver][0].ready_percent = 7'd0;
    sink_cfg[receiver][1].ready_percent = 7'd0;
    waited = 0;
    do begin
      falling_edge(receiver);
      waited++;
    end while (waited < 4000 && (u_payload.live[receiver][site[0]] !== 1'b1 ||
                                 u_payload.live[receiver][site[1]] !== 1'b1));
    checks++;
    if (waited >= 4000) begin
      fail($sformatf("die %0d: the outputs of streams 0 and 1 never held a beat together", receiver
           ));
      set_sinks(100);
      continue;
    end
    tick(receiver, 4);
    falling_edge(receiver);
    u_payload.flip(receiver, site[0], rng_payload.draw(), rng_payload.draw());
    u_payload.flip(receiver, site[1], rng_payload.draw(), rng_payload.draw());
    sink_cfg[receiver][0].ready_percent = 7'd100;
    sink_cfg[receiver][1].ready_percent = 7'd100;
    tick(receiver, 40);
    read_count(receiver, CountBufferCorrect, count_after);
    checks++;
    if (u_payload.paired_corrections[receiver] != prior + 1)
      fail($sformatf(
           "die %0d: %0d cycles with both outputs correcting, one wanted",
           receiver,
           u_payload.paired_corrections[receiver] - prior
           ));
    checks++;
    if (count_after != count_before + 2)
      fail($sformatf(
           "die %0d: CNT_BUFFER_CORRECT went from %0d to %0d for two words corrected in one cycle",
           receiver,
           count_before,
           count_after
           ));
    expect_reg(receiver, count_addr(CountUncorrectable), '1, uncorrectable, "CNT_UNCORRECTABLE");
    if (u_payload.paired_corrections[receiver] == prior + 1 && count_after == count_before + 2)
      done++;
    tick(receiver, 200);
  end
  $display("%0d of %0d pairs corrected in one cycle and counted as two", done, rounds);
  checks++;
  if (done != rounds) fail($sformatf("%0d of %0d pairs counted as two", done, rounds));
  drain_background(200000);
  expect_no_loss();
endtask

// Each AXI4 bridge corrects a word on its request side and one on its response side in the same cycle, and
// the correction counter adds two, because every side of a bridge is a decoder of its own. A subordinate
// attempt in which the flipped request word did not enter its stage at the edge of the R beat is repeated.
task automatic test_payload_sides();
  int rounds, done;
  logic [31:0] count_before, count_after, uncorrectable[2];
  bit ok, aligned;
  string text;
  rounds = 4;
  void'($value$plusargs("sides=%d", rounds));
  rng_payload = new(13, 5);
  planned = 6 * rounds + 14;
  release_resets();
  check_identity();
  wait_both_active(40000);
  for (int d = 0; d < 2; d++) begin
    enable_loss_irq(d);
    read_count(d, CountUncorrectable, uncorrectable[d]);
  end
  watch_cuts = 1'b1;
  start_background();
  tick(0, 2000);

  // the manager's pipeline from a response read and from a port handshake to its corrected pulse
  for (int d = 0; d < 2; d++) begin
    read_count(d, CountBufferCorrect, count_before);
    u_payload.pair(d, u_payload.PairCalibrate, rng_payload.draw(), ok, aligned, text);
    tick(d, 40);
    read_count(d, CountBufferCorrect, count_after);
    $display("die %0d: manager alone, %s, CNT_BUFFER_CORRECT %0d to %0d", d, text, count_before,
             count_after);
    checks++;
    if (!ok || count_after != count_before + 2)
      fail($sformatf(
           "die %0d: manager alone, %s, CNT_BUFFER_CORRECT %0d to %0d",
           d,
           text,
           count_before,
           count_after
           ));
  end

  done = 0;
  for (int round = 0; round < 2 * rounds; round++) begin
    int die, bridge, attempts, expected;
    string name;
    die = round % 2;
    bridge = round / 2 % 2 == 0 ? u_payload.PairSubordinate : u_payload.PairManager;
    name = bridge == u_payload.PairSubordinate ? "subordinate" : "manager";
    aligned = 1'b0;
    attempts = 0;
    while (!aligned && attempts < 30) begin
      read_count(die, CountBufferCorrect, count_before);
      u_payload.pair(die, bridge, rng_payload.draw(), ok, aligned, text);
      tick(die, 40);
      read_count(die, CountBufferCorrect, count_after);
      attempts++;
      $display("die %0d: %s, %s, CNT_BUFFER_CORRECT %0d to %0d at cycle %0d", die, name, text,
               count_before, count_after, cycle);
      checks++;
      if (!ok) fail($sformatf("die %0d: %s, %s", die, name, text));

      // a word that missed the R beat may be corrected later or read again clean, so only a pair counts
      expected = 2;
      if (!aligned && bridge == u_payload.PairSubordinate) continue;
      checks++;
      if (count_after != count_before + 32'(expected))
        fail($sformatf(
             "die %0d: %s corrected %0d words, %s in one cycle, CNT_BUFFER_CORRECT went from %0d to %0d",
             die,
             name,
             expected,
             aligned ? "a request and a response word" : "not",
             count_before,
             count_after
             ));
      else if (aligned) done++;
      tick(die, 100);
    end
    checks++;
    if (!aligned)
      fail($sformatf(
           "die %0d: %s sides never corrected in one cycle in %0d attempts", die, name, attempts));
  end
  $display("%0d of %0d bridge side pairs corrected in one cycle and counted as two", done,
           2 * rounds);
  drain_background(200000);
  expect_no_loss();
  for (int d = 0; d < 2; d++)
    expect_reg(d, count_addr(CountUncorrectable), '1, uncorrectable[d], "CNT_UNCORRECTABLE");
endtask
