// counters that stay at zero from reset when nothing is upset or lost
localparam int QuietCounts[12] = '{
    CountScrubCorrect,
    CountUncorrectable,
    CountTmrMismatch0,
    CountTmrMismatch0 + 1,
    CountTmrMismatch0 + 2,
    CountLoss0,
    CountLoss0 + 1,
    CountLoss0 + 2,
    CountLoss0 + 3,
    CountReplayCorrect,
    CountBufferCorrect,
    CountUpset
};

// loss, link failed, uncorrectable, TMR mismatch, corrected and upset bits
localparam logic [31:0] QuietErrors = 32'h617;

int planted_unknown[2] = '{0, 0};

function automatic int unknown_controls(input int die);
  return die == 0 ? g_die[0].unknown_controls : g_die[1].unknown_controls;
endfunction

function automatic int known_checked(input int die);
  return die == 0 ? g_die[0].known_checked : g_die[1].known_checked;
endfunction

function automatic int unknown_unqualified(input int die);
  return die == 0 ? g_die[0].unknown_unqualified : g_die[1].unknown_unqualified;
endfunction

task automatic expect_quiet(input string when);
  logic [31:0] value;
  for (int d = 0; d < 2; d++) begin
    foreach (QuietCounts[i]) begin
      read_count(d, QuietCounts[i], value);
      checks++;
      if (value !== 32'd0)
        fail($sformatf("die %0d: COUNT[%0d] reads 0x%08h %s", d, QuietCounts[i], value, when));
    end
    reg_read(d, RegErrStatus, value);
    checks++;
    if ((value & QuietErrors) !== 32'd0)
      fail($sformatf("die %0d: ERR_STATUS reads 0x%08h %s", d, value, when));
    checks++;
    if (irq[d] !== 1'b0) fail($sformatf("die %0d: interrupt is %b %s", d, irq[d], when));
  end
endtask

// an unknown value forced on an interrupt pin for one cycle must be caught by the checker; a design that
// runs in two states turns the forced value into a known one, which the caller learns from seen
task automatic plant_unknown(input int die, output bit seen);
  int prior;
`ifdef VERILATOR
  // two states: a forced unknown would reach the register checker as a wrong level, so nothing is planted
  seen = 1'b0;
  return;
`endif
  prior = unknown_controls(die);
  falling_edge(die);
  if (die == 0) force g_die[0].u_dut.irq = 1'bx;
  else force g_die[1].u_dut.irq = 1'bx;
  #1;
  seen = irq[die] === 1'bx;
  falling_edge(die);
  if (die == 0) release g_die[0].u_dut.irq;
  else release g_die[1].u_dut.irq;
  tick(die, 2);
  planted_unknown[die] += unknown_controls(die) - prior;
  if (!seen) return;
  checks++;
  if (unknown_controls(die) != prior + 1)
    fail($sformatf(
         "die %0d: an unknown interrupt for one cycle was counted %0d times",
         die,
         unknown_controls(
             die
         ) - prior
         ));
endtask

// a run from an unknown or random start state: nothing corrected, uncorrectable or lost, no unknown control
task automatic test_start_state();
  bit must_see;
  must_see = $test$plusargs("unknown_states");
`ifdef VERILATOR
  must_see = 1'b0;
`endif
  planned  = 60;
  release_resets();
  tick(0, 4);
  expect_quiet("right after reset");
  check_identity();
  wait_both_active(40000);
  expect_quiet("after training");
  for (int d = 0; d < 2; d++) reg_write(d, RegIntEnable, 32'h1);
  watch_cuts = 1'b1;
  start_background();
  tick(0, 8000);
  drain_background(150000);
  tick(0, 200);
  expect_quiet("after the traffic");
  expect_no_loss();
  for (int d = 0; d < 2; d++) begin
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
    $display(
        "die %0d: control outputs checked in %0d cycles, %0d with an unknown last or error flag while not valid",
        d, known_checked(d), unknown_unqualified(d));
    checks++;
    if (known_checked(d) < 10000)
      fail($sformatf("die %0d: control outputs checked in %0d cycles", d, known_checked(d)));
  end
  for (int d = 0; d < 2; d++) begin
    bit seen;
    plant_unknown(d, seen);
    if (!seen) $display("die %0d: the design holds no unknown values in this run", d);
    checks++;
    if (must_see && !seen)
      fail($sformatf("die %0d: an unknown value could not be forced on irq", d));
  end
endtask
