// register offsets and bits of the upset checks
localparam int CountScrubCorrect = 6;
localparam int CountUncorrectable = 7;
localparam int CountTmrMismatch = 8;
localparam int CountReplayCorrect = 16;
localparam int CountBufferCorrect = 20;
localparam int CountUpset = 21;
localparam int ErrLinkFailed = 1;
localparam int ErrUncorrectable = 2;
localparam int ErrCrc = 3;
localparam int ErrTmr = 4;
localparam int ErrSideband = 5;
localparam int ErrRetrain = 8;
localparam int ErrCorrected = 9;
localparam int ErrUpset = 10;

random_source rng_upset;
bit upset_traffic_done;
int upset_hits[2][UpsetUnits];
int upset_copy_hits[UpsetUnits][3];
int upset_outside[2];
int upset_fsm[2][3];
int word_flips[2][3];
int upset_deck[2][$];
bit [255:0] upset_reached[2][UpsetUnits];

function automatic logic [11:0] count_addr(input int index);
  return RegCount + 12'(4 * index);
endfunction

task automatic die_negedge(input int die);
  if (die == 0) @(negedge clk_a);
  else @(negedge clk_b);
endtask

// waits for a counter to move past its old value and checks that it moved by one
task automatic expect_one_more(input int die, input int index, input logic [31:0] old,
                               input int limit, input string what);
  logic [31:0] now;
  int waited;
  waited = 0;
  reg_read(die, count_addr(index), now);
  while (now == old && waited < limit) begin
    tick(die, 16);
    waited += 19;
    reg_read(die, count_addr(index), now);
  end
  checks++;
  if (now != old + 1)
    fail($sformatf(
         "die %0d: %s counter went from %0d to %0d in %0d cycles", die, what, old, now, waited));
endtask

// every register of a die once, in random order, before any register twice
function automatic void next_site(input int die, output int unit, output int index);
  int pick, site;
  if (upset_deck[die].size() == 0)
    for (int u = 0; u < UpsetUnits; u++)
    for (int i = 0; i < u_upset.registers(u); i++) upset_deck[die].push_back(256 * u + i);
  pick = int'(rng_upset.draw() % upset_deck[die].size());
  site = upset_deck[die][pick];
  upset_deck[die].delete(pick);
  unit  = site / 256;
  index = site % 256;
endfunction

// half of the upsets walk through every register and half pick a unit first, so that a unit of one
// register is still upset often
task automatic upset_registers();
  int die, unit, index, copy, bit_index;
  while (!upset_traffic_done) begin
    tick(0, 2 + int'(rng_upset.draw() % 11));
    die = int'(rng_upset.draw() % 2);
    if (rng_upset.chance(50)) next_site(die, unit, index);
    else begin
      do unit = int'(rng_upset.draw() % UpsetUnits); while (u_upset.registers(unit) == 0);
      index = int'(rng_upset.draw() % u_upset.registers(unit));
    end
    copy = int'(rng_upset.draw() % 3);
    bit_index = int'(rng_upset.draw() % 4096);
    die_negedge(die);
    u_upset.hit(die, unit, index, copy, bit_index);
    upset_hits[die][unit]++;
    upset_reached[die][unit][index] = 1'b1;
    upset_copy_hits[unit][copy]++;
    if (unit == UnitLinkFsm) upset_fsm[die][copy]++;
    else if (unit == UnitReset && bit_index % 2 == 1) begin
      // A second stage drives copy net copy_n[copy], so the upset is a transient on that net across one
      // edge, which the interface specification counts twice in both mismatch counters.
      upset_outside[die] += 2;
      upset_fsm[die][copy] += 2;
    end else upset_outside[die]++;
  end
endtask

// a word just written to a receive or ingress buffer is read exactly once, so its flip must be
// corrected exactly once
task automatic upset_words(input int wanted);
  int die, kind, index, address, width, done;
  bit written;
  logic [31:0] old;
  done = 0;
  while (!upset_traffic_done && done < wanted) begin
    die   = int'(rng_upset.draw() % 2);
    kind  = rng_upset.chance(50) ? WordRx : WordIngress;
    index = int'(rng_upset.draw() % (kind == WordRx ? 4 : 2 * Streams));
    reg_read(die, count_addr(CountBufferCorrect), old);
    written = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 400 && !written; wait_cycles++) begin
      die_negedge(die);
      if (kind == WordRx) begin
        written = u_upset.rx_wr_en[die][index] === 1'b1;
        address = int'(u_upset.rx_wr_addr[die][index]);
        width   = u_upset.rx_width[die][index];
      end else begin
        written = u_upset.ingress_wr_en[die][index/2][index%2] === 1'b1;
        address = int'(u_upset.ingress_wr_addr[die][index/2][index%2]);
        width   = u_upset.ingress_width[die][index/2][index%2];
      end
    end
    if (!written) continue;
    die_negedge(die);
    u_upset.flip(die, kind, index, address, WordWidthMax'(1) << (rng_upset.draw() % width));
    word_flips[die][kind]++;
    done++;
    expect_one_more(die, CountBufferCorrect, old, 20000,
                    kind == WordRx ? "receive buffer correction" : "ingress buffer correction");
  end
endtask

// the link is idle, so no flit overwrites a flipped replay word before the scrubber reads it
task automatic upset_replay(input int wanted);
  bit used[2][4][128];
  int die, bank, row;
  logic [31:0] old;
  for (int k = 0; k < wanted; k++) begin
    do begin
      die  = int'(rng_upset.draw() % 2);
      bank = int'(rng_upset.draw() % 4);
      row  = int'(rng_upset.draw() % 128);
    end while (used[die][bank][row]);
    used[die][bank][row] = 1'b1;
    reg_read(die, count_addr(CountScrubCorrect), old);
    die_negedge(die);
    u_upset.flip(die, WordReplay, bank, row,
                 WordWidthMax'(1) << (rng_upset.draw() % u_upset.replay_width[die][bank]));
    word_flips[die][WordReplay]++;
    expect_one_more(die, CountScrubCorrect, old, 9000, "scrub correction");
  end
endtask

// the campaign must reach every voted register of the build
task automatic expect_upset_sites();
  string faults[$];
  u_upset.check_sites(faults);
  checks++;
  foreach (faults[i]) fail(faults[i]);
  $display("%0d ptd_tmr_reg instances, %0d and %0d sites", tb_pkg::voted_registers,
           u_upset.voted_sites[0], u_upset.voted_sites[1]);
endtask

task automatic test_upset_sites();
  release_resets();
  expect_upset_sites();
  check_identity();
  wait_both_active(40000);
endtask

task automatic test_upset();
  int packets, transactions, ready, words, replays, least;
  logic [31:0] retrains[2], replays_before[2];
  packets = 40;
  transactions = 300;
  ready = 60;
  words = 40;
  replays = 24;
  least = 3;
  void'($value$plusargs("packets=%d", packets));
  void'($value$plusargs("transactions=%d", transactions));
  void'($value$plusargs("ready=%d", ready));
  void'($value$plusargs("word_flips=%d", words));
  void'($value$plusargs("replay_flips=%d", replays));
  void'($value$plusargs("least_upsets=%d", least));
  rng_upset = new(6, 5);
  release_resets();
  expect_upset_sites();
  check_identity();
  wait_both_active(40000);

  // clean start
  for (int d = 0; d < 2; d++) begin
    reg_write(d, RegErrStatus, '1);
    reg_read(d, count_addr(CountRetrains), retrains[d]);
    reg_read(d, count_addr(CountReplays), replays_before[d]);
    expect_reg(d, count_addr(CountUpset), '1, 0, "CNT_UPSET before upsets");
    for (int k = 0; k < 3; k++)
    expect_reg(d, count_addr(CountTmrMismatch + k), '1, 0, $sformatf(
               "CNT_TMR_MISMATCH%0d before upsets", k));
  end

  // traffic with upsets
  set_sinks(ready);
  start_streams(channel_mask_all(), packets, 64, 4096, 100);
  if (HasAxi) begin
    start_axi(transactions, 80, 1'b0, 8, 16);
    for (int d = 0; d < 2; d++) manager_cfg[d].id_range = 6'd63;
  end
  upset_traffic_done = 1'b0;
  fork
    begin
      wait_drained(400000);
      upset_traffic_done = 1'b1;
    end
    upset_registers();
    upset_words(words);
  join
  $display("traffic and register upsets ended at cycle %0d", cycle);

  upset_replay(replays);

  // report
  for (int u = 0; u < UpsetUnits; u++)
    if (u_upset.registers(u) != 0)
      $display(
          "%s: %0d registers, upsets die 0 %0d, die 1 %0d, registers reached %0d and %0d, copies %0d/%0d/%0d",
          u_upset.unit_name(
              u
          ),
          u_upset.registers(
              u
          ),
          upset_hits[0][u],
          upset_hits[1][u],
          $countones(
              upset_reached[0][u]
          ),
          $countones(
              upset_reached[1][u]
          ),
          upset_copy_hits[u][0],
          upset_copy_hits[u][1],
          upset_copy_hits[u][2]
      );
  for (int d = 0; d < 2; d++)
    $display(
        "die %0d: %0d upsets outside the link state machine, %0d/%0d/%0d in its copies, %0d receive, %0d ingress and %0d replay words flipped",
        d,
        upset_outside[d],
        upset_fsm[d][0],
        upset_fsm[d][1],
        upset_fsm[d][2],
        word_flips[d][WordRx],
        word_flips[d][WordIngress],
        word_flips[d][WordReplay]
    );
  if (HasAxi)
    for (int d = 0; d < 2; d++) begin
      $display("die %0d: at most %0d reads and %0d writes outstanding", d,
               manager_stat[d].most_reads, manager_stat[d].most_writes);
      checks++;
      if (manager_stat[d].most_reads < 16 || manager_stat[d].most_writes < 16)
        fail($sformatf("die %0d: fewer than 16 reads or writes were outstanding", d));
    end

  // campaign reach
  for (int u = 0; u < UpsetUnits; u++)
    if (u_upset.registers(u) != 0) begin
      for (int d = 0; d < 2; d++) begin
        checks++;
        if (upset_hits[d][u] < least)
          fail($sformatf("die %0d: only %0d upsets in %s", d, upset_hits[d][u], u_upset.unit_name(u)
               ));
        checks++;
        if (upset_reached[d][u] != (256'(1) << u_upset.registers(u)) - 256'(1))
          fail($sformatf(
               "die %0d: %0d of %0d registers of %s never upset",
               d,
               u_upset.registers(
                   u
               ) - $countones(
                   upset_reached[d][u]
               ),
               u_upset.registers(
                   u
               ),
               u_upset.unit_name(
                   u
               )
               ));
      end
      for (int k = 0; k < 3; k++) begin
        checks++;
        if (upset_copy_hits[u][k] == 0)
          fail($sformatf("copy %0d of %s never upset", k, u_upset.unit_name(u)));
      end
    end
  for (int d = 0; d < 2; d++) begin
    checks++;
    if (word_flips[d][WordRx] + word_flips[d][WordIngress] == 0 || word_flips[d][WordReplay] == 0)
      fail($sformatf("die %0d: a buffer kind got no flipped word", d));
  end

  // counters and sticky bits
  for (int d = 0; d < 2; d++) begin
    logic [31:0] errors;
    expect_reg(d, count_addr(CountUpset), '1, 32'(upset_outside[d]), "CNT_UPSET");
    for (int k = 0; k < 3; k++)
    expect_reg(d, count_addr(CountTmrMismatch + k), '1, 32'(upset_fsm[d][k]), $sformatf(
               "CNT_TMR_MISMATCH%0d", k));
    expect_reg(d, count_addr(CountBufferCorrect), '1,
               32'(word_flips[d][WordRx] + word_flips[d][WordIngress]), "CNT_BUFFER_CORRECT");
    expect_reg(d, count_addr(CountScrubCorrect), '1, 32'(word_flips[d][WordReplay]),
               "CNT_SCRUB_CORRECT");
    expect_reg(d, count_addr(CountReplayCorrect), '1, 0, "CNT_REPLAY_CORRECT");
    expect_reg(d, count_addr(CountUncorrectable), '1, 0, "CNT_UNCORRECTABLE");
    expect_reg(d, count_addr(CountCrcErrors), '1, 0, "CNT_CRC_ERROR");
    expect_reg(d, count_addr(CountRetrains), '1, retrains[d], "CNT_RETRAIN");
    expect_reg(d, count_addr(CountReplays), '1, replays_before[d], "CNT_REPLAY");
    errors = '0;
    errors[ErrUpset] = upset_outside[d] != 0;
    errors[ErrTmr] = upset_fsm[d][0] + upset_fsm[d][1] + upset_fsm[d][2] != 0;
    errors[ErrCorrected] = 1'b1;
    expect_reg(d, RegErrStatus,
               32'(1 << ErrSessionLost | 1 << ErrLinkFailed | 1 << ErrUncorrectable |
                   1 << ErrCrc | 1 << ErrTmr | 1 << ErrSideband | 1 << ErrRetrain |
                   1 << ErrCorrected | 1 << ErrUpset),
               errors, "ERR_STATUS");
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
  end
endtask
