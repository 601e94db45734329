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

task automatic read_mismatch(input int die, output logic [31:0] value[4]);
  for (int copy = 0; copy < 3; copy++) read_count(die, CountTmrMismatch0 + copy, value[copy]);
  read_count(die, CountUpset, value[3]);
endtask

task automatic tree_pulse(input int die, input int copy);
  int prior;
  prior = tree_pulses;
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
