// step timeouts, counters and sideband fields
localparam int TimeoutLaneTest = 1280;
localparam int TimeoutDeskew = 1536;
localparam int TimeoutLinkUp = 1536;
localparam int TimeBackoff = 512;
localparam int TimeoutSlack = 4;
localparam int MaxAttempts = 8;
localparam int CountSideband = 11;
localparam int ErrLinkUp = 7;
localparam logic [11:0] RegWatchdogPeriod = 12'h00C;
localparam int MessageHello = 1;
localparam int MessageLinkUp = 4;
localparam int MessageRetrain = 5;
localparam int MessageLoss = 6;
localparam int MessageSession = 5;
localparam int CauseWatchdog = 1;
localparam int CauseRegister = 2;
localparam int CauseLinkFailed = 4;

// link state changes of each die, in order, in cycles of die 0
typedef struct {
  longint cycle;
  logic [3:0] from;
  logic [3:0] to;
} state_change_t;

state_change_t state_changes[2][$];
logic [3:0] state_seen[2] = '{4'd0, 4'd0};

always @(posedge clk_a) note_state(0);
always @(posedge clk_b) note_state(1);

function automatic void note_state(input int die);
  state_change_t change;
  if ($isunknown(link_state[die]) || link_state[die] == state_seen[die]) return;
  change.cycle = cycle;
  change.from = state_seen[die];
  change.to = link_state[die];
  state_changes[die].push_back(change);
  state_seen[die] = link_state[die];
endfunction

function automatic string state_name(input logic [3:0] state);
  case (state)
    4'd0: return "DISABLED";
    StateHello: return "HELLO";
    StateLaneTest: return "LANE_TEST";
    StateLaneReport: return "LANE_REPORT";
    StateDeskew: return "DESKEW";
    StateLinkUp: return "LINK_UP";
    StateActive: return "ACTIVE";
    StateBackoff: return "BACKOFF";
    StateFailed: return "FAILED";
    default: return $sformatf("state %0d", state);
  endcase
endfunction

function automatic int changes_between(input int die, input int mark, input logic [3:0] from,
                                       input logic [3:0] to);
  int count;
  count = 0;
  for (int i = mark; i < state_changes[die].size(); i++)
  if (state_changes[die][i].from == from && state_changes[die][i].to == to) count++;
  return count;
endfunction

function automatic int changes_into(input int die, input int mark, input logic [3:0] to);
  int count;
  count = 0;
  for (int i = mark; i < state_changes[die].size(); i++)
  if (state_changes[die][i].to == to) count++;
  return count;
endfunction

// index of the first change from one state to another after mark, or -1
function automatic int first_change(input int die, input int mark, input logic [3:0] from,
                                    input logic [3:0] to);
  for (int i = mark; i < state_changes[die].size(); i++)
  if (state_changes[die][i].from == from && state_changes[die][i].to == to) return i;
  return -1;
endfunction

task automatic show_changes(input int die, input int mark);
  string line;
  line = "";
  for (int i = mark; i < state_changes[die].size(); i++)
    line = {
      line, $sformatf(" %0d:%s", state_changes[die][i].cycle, state_name(state_changes[die][i].to))
    };
  $display("die %0d: link states since the fault:%s", die, line);
endtask

// every stay in a state that ended in a given next state lasts its timeout
task automatic expect_dwell(input int die, input int mark, input logic [3:0] state,
                            input logic [3:0] next, input int cycles);
  for (int i = mark + 1; i < state_changes[die].size(); i++)
    if (state_changes[die][i].from == state && state_changes[die][i].to == next) begin
      longint stay;
      stay = state_changes[die][i].cycle - state_changes[die][i-1].cycle;
      checks++;
      if (stay < cycles - TimeoutSlack || stay > cycles + TimeoutSlack)
        fail($sformatf(
             "die %0d: %s left for %s after %0d cycles at cycle %0d, the step takes %0d",
             die,
             state_name(
                 state
             ),
             state_name(
                 next
             ),
             stay,
             state_changes[die][i].cycle,
             cycles
             ));
    end
endtask

// PHY and sideband faults of one direction, named by its sending die
function automatic void phy_hold(input int dir, input bit on);
  if (dir == 0) g_phy[0].u_phy.hold_valid = on;
  else g_phy[1].u_phy.hold_valid = on;
endfunction

function automatic void phy_skew(input int dir, input int lane, input int words);
  if (dir == 0) g_phy[0].u_phy.extra_skew[lane] = words;
  else g_phy[1].u_phy.extra_skew[lane] = words;
endfunction

function automatic void sideband_faults(input int dir, input logic [15:0] drop,
                                        input logic [15:0] corrupt);
  if (dir == 0) begin
    g_phy[0].u_phy.sideband_drop_types = drop;
    g_phy[0].u_phy.sideband_corrupt_types = corrupt;
  end else begin
    g_phy[1].u_phy.sideband_drop_types = drop;
    g_phy[1].u_phy.sideband_corrupt_types = corrupt;
  end
endfunction

function automatic int sideband_sent(input int dir, input int kind);
  return dir == 0 ? g_phy[0].u_phy.sideband_sent[kind] : g_phy[1].u_phy.sideband_sent[kind];
endfunction

function automatic logic [63:0] sideband_last(input int dir, input int kind);
  return dir == 0 ? g_phy[0].u_phy.sideband_last[kind] : g_phy[1].u_phy.sideband_last[kind];
endfunction

function automatic int sideband_requests(input int dir, input int kind);
  return dir == 0 ? g_phy[0].u_phy.sideband_requests[kind] : g_phy[1].u_phy.sideband_requests[kind];
endfunction

function automatic logic [63:0] sideband_request_last(input int dir, input int kind);
  return dir == 0 ? g_phy[0].u_phy.sideband_request_last[kind] :
      g_phy[1].u_phy.sideband_request_last[kind];
endfunction

function automatic int sideband_corrupted(input int dir);
  return dir == 0 ? g_phy[0].u_phy.sideband_corrupted : g_phy[1].u_phy.sideband_corrupted;
endfunction

function automatic int sideband_dropped(input int dir);
  return dir == 0 ? g_phy[0].u_phy.sideband_dropped : g_phy[1].u_phy.sideband_dropped;
endfunction

// The words of the receiving die are lost while it runs the lane test, for as many lane tests as asked, so
// its check never completes.
int lane_tests_lost[2] = '{0, 0};
bit [1:0] lane_test_held = '0;

always @(posedge clk_a) hold_lane_test(0);
always @(posedge clk_b) hold_lane_test(1);

function automatic void hold_lane_test(input int die);
  bit hold;
  hold = lane_tests_lost[die] > 0 && link_state[die] == StateLaneTest;
  if (lane_test_held[die] && !hold) lane_tests_lost[die]--;
  if (hold != lane_test_held[die]) phy_hold(1 - die, hold);
  lane_test_held[die] = hold;
endfunction

// counters and marks taken before each case
typedef struct {
  int mark[2];
  int cuts[2];
  longint sessions[2];
  logic [31:0] lost[2];
  logic [31:0] attempts[2];
  logic [31:0] retrains[2];
  logic [31:0] sideband[2];
  int retrain_messages[2];
  int loss_messages[2];
} fail_snapshot_t;

task automatic fail_snapshot(output fail_snapshot_t snap);
  int prior[2];
  loss_snapshot(prior, snap.sessions, snap.lost);
  for (int d = 0; d < 2; d++) begin
    snap.cuts[d] = prior[d];
    read_count(d, CountAttempts, snap.attempts[d]);
    read_count(d, CountRetrains, snap.retrains[d]);
    read_count(d, CountSideband, snap.sideband[d]);
    reg_write(d, RegErrStatus, '1);
    snap.mark[d] = state_changes[d].size();
    snap.retrain_messages[d] = sideband_requests(d, MessageRetrain);
    snap.loss_messages[d] = sideband_requests(d, MessageLoss);
  end
endtask

// the die that decided to retrain or cut sent the message with its cause, checked in the tests that ask
bit check_messages = 1'b0;

task automatic expect_message(input int die, input int kind, input int prior, input int cause);
  logic [63:0] message;
  if (!check_messages) return;
  message = sideband_request_last(die, kind);
  checks++;
  if (sideband_requests(die, kind) == prior || message[27:24] != 4'(cause))
    fail($sformatf(
         "die %0d: %0d messages of type %0d sent, the last 0x%016h, want cause %0d",
         die,
         sideband_requests(
             die, kind
         ) - prior,
         kind,
         message,
         cause
         ));
endtask

// a retrain requested through the control register
task automatic request_retrain(input fail_snapshot_t snap, output int die);
  die = int'(rng.draw() % 2);
  reg_write(die, RegCtrl, 32'h7);
  $display("die %0d: retrain requested at cycle %0d", die, cycle);
endtask

task automatic expect_count(input int die, input int index, input logic [31:0] earlier,
                            input int low, input int high, input string what);
  logic [31:0] value;
  read_count(die, index, value);
  checks++;
  if (int'(value - earlier) < low || int'(value - earlier) > high)
    fail($sformatf("die %0d: %s counted %0d, want %0d to %0d", die, what, value - earlier, low, high
         ));
endtask

// a retrain that fails once in a step and succeeds at the next attempt keeps its session
task automatic expect_retrain_kept(input fail_snapshot_t snap, input logic [3:0] step);
  logic [31:0] status;
  for (int d = 0; d < 2; d++) begin
    show_changes(d, snap.mark[d]);
    checks++;
    if (changes_between(
            d, snap.mark[d], step, StateBackoff
        ) != 1 || changes_into(
            d, snap.mark[d], StateBackoff
        ) != 1 || changes_into(
            d, snap.mark[d], StateFailed
        ) != 0)
      fail($sformatf("die %0d: want one failed attempt, in %s", d, state_name(step)));
    expect_dwell(d, snap.mark[d], step, StateBackoff,
                 step == StateLaneTest ? TimeoutLaneTest : TimeoutLinkUp);
    expect_dwell(d, snap.mark[d], StateBackoff, StateHello, TimeBackoff);
    expect_count(d, CountAttempts, snap.attempts[d], 2, 2, "training attempts");
    expect_count(d, CountRetrains, snap.retrains[d], 1, 1, "retrains");
    reg_read(d, RegErrStatus, status);
    checks++;
    if (status[ErrSessionLost] || status[ErrLinkFailed] || !status[ErrRetrain] ||
        !status[ErrLinkUp] || cuts[d] != snap.cuts[d])
      fail($sformatf(
           "die %0d: ERR_STATUS 0x%03h, %0d cuts after a retrain that recovered",
           d,
           status,
           cuts[d] - snap.cuts[d]
           ));
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
  end
endtask

// the step fails at every attempt, so a die fails the link at its eighth attempt and both dies cut
task automatic expect_link_failed(input fail_snapshot_t snap, input logic [3:0] step,
                                  input int timeout, input int limit, output int failed_die);
  int waited, index, earlier;
  logic [31:0] status, lost;
  failed_die = -1;
  waited = 0;
  while (failed_die < 0 && waited < limit) begin
    tick(0);
    waited++;
    for (int d = 0; d < 2; d++)
    if (failed_die < 0 && changes_into(d, snap.mark[d], StateFailed) != 0) failed_die = d;
  end
  checks++;
  if (failed_die < 0) begin
    for (int d = 0; d < 2; d++) show_changes(d, snap.mark[d]);
    fail($sformatf("neither die failed the link within %0d cycles", limit));
    return;
  end
  $display("die %0d: link failed at cycle %0d", failed_die, cycle);

  // status and interrupt of the failed die
  reg_read(failed_die, RegStatus, status);
  checks++;
  if (status[4:0] != {1'b0, StateFailed})
    fail($sformatf("die %0d: STATUS 0x%03h once failed", failed_die, status));
  reg_read(failed_die, RegErrStatus, status);
  checks++;
  if (!status[ErrLinkFailed] || !status[ErrSessionLost])
    fail($sformatf("die %0d: ERR_STATUS 0x%03h once failed", failed_die, status));
  reg_write(failed_die, RegIntEnable, 32'h1 << ErrLinkFailed);
  tick(failed_die, 2);
  checks++;
  if (irq[failed_die] !== 1'b1)
    fail($sformatf("die %0d: no interrupt for the failed link", failed_die));
  reg_write(failed_die, RegErrStatus, 32'h1 << ErrLinkFailed);
  tick(failed_die, 2);
  checks++;
  if (irq[failed_die] !== 1'b0)
    fail($sformatf("die %0d: interrupt held after the link-failed bit was cleared", failed_die));
  reg_write(failed_die, RegErrStatus, 32'h1 << ErrSessionLost);
  reg_write(failed_die, RegIntEnable, 32'h1 << ErrSessionLost);

  // both dies cut the session
  waited = 0;
  while ((cuts[0] == snap.cuts[0] || cuts[1] == snap.cuts[1]) && waited < 4000) begin
    tick(0);
    waited++;
  end
  tick(0, 2000);
  for (int d = 0; d < 2; d++) begin
    show_changes(d, snap.mark[d]);
    checks++;
    if (cuts[d] == snap.cuts[d]) fail($sformatf("die %0d: no interrupt for the loss", d));
    // the bits of the failed die were read and cleared above
    if (d != failed_die) begin
      reg_read(d, RegErrStatus, status);
      checks++;
      if (!status[ErrSessionLost]) fail($sformatf("die %0d: session-lost bit not set", d));
    end
    lost = 0;
    for (int c = 0; c < 4; c++) begin
      logic [31:0] count;
      read_count(d, CountLoss0 + c, count);
      lost += count;
    end
    checks++;
    if (lost <= snap.lost[d]) fail($sformatf("die %0d: no loss counter counted the cut", d));

    // every failed attempt of the die failed in the step, and each waited out the timeouts
    checks++;
    for (int i = snap.mark[d]; i < state_changes[d].size(); i++)
    if ((state_changes[d][i].to == StateBackoff || state_changes[d][i].to == StateFailed) &&
          state_changes[d][i].from != step) begin
      fail($sformatf(
           "die %0d: an attempt failed in %s at cycle %0d",
           d,
           state_name(
               state_changes[d][i].from
           ),
           state_changes[d][i].cycle
           ));
      break;
    end
    expect_dwell(d, snap.mark[d], step, StateBackoff, timeout);
    expect_dwell(d, snap.mark[d], step, StateFailed, timeout);
    expect_dwell(d, snap.mark[d], StateBackoff, StateHello, TimeBackoff);
  end

  // the first die to fail did so at its eighth attempt in a row
  index   = first_change(failed_die, snap.mark[failed_die], step, StateFailed);
  earlier = 0;
  for (int i = snap.mark[failed_die]; i < index; i++)
    if (state_changes[failed_die][i].to == StateBackoff) earlier++;
  checks++;
  if (index < 0 || earlier != MaxAttempts - 1)
    fail($sformatf(
         "die %0d: failed after %0d failed attempts, want %0d", failed_die, earlier, MaxAttempts - 1
         ));
  expect_count(failed_die, CountAttempts, snap.attempts[failed_die], MaxAttempts, 2 * MaxAttempts,
               "training attempts");
  expect_message(failed_die, MessageLoss, snap.loss_messages[failed_die], CauseLinkFailed);

  // a failed link answers every new AXI4 request at once with SLVERR
  if (HasAxi && link_state[failed_die] == StateFailed) begin
    checks++;
    if (tbm_mm_count(failed_die, 6) == 0)
      fail($sformatf("die %0d: no request answered while the link was failed", failed_die));
  end
endtask

// the faults are gone, both dies are told to retrain and start a new session
task automatic recover_failed(input fail_snapshot_t snap);
  for (int d = 0; d < 2; d++) reg_write(d, RegErrStatus, '1);
  reg_write(0, RegCtrl, 32'h7);
  reg_write(1, RegCtrl, 32'h7);
  wait_both_active(40000);
  expect_new_sessions(snap.sessions);
  for (int d = 0; d < 2; d++) begin
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
    reg_write(d, RegErrStatus, '1);
  end
endtask

// a peer reset in a step of a retrain: the surviving die sees a HELLO without a session and restarts
task automatic peer_reset_in(input logic [3:0] step);
  fail_snapshot_t snap;
  int survivor, peer, hellos, losses, index, requester;
  bit seen;
  logic [31:0] status;
  survivor = int'(rng.draw() % 2);
  peer = 1 - survivor;
  fail_snapshot(snap);
  hellos = sideband_sent(peer, MessageHello);
  losses = sideband_sent(survivor, MessageLoss);
  request_retrain(snap, requester);
  wait_link_state(survivor, step, 20000, seen);
  checks++;
  if (!seen) fail($sformatf("die %0d never reached %s in the retrain", survivor, state_name(step)));
  tick(0, int'(rng.draw() % 16));
  $display("die %0d reset while die %0d is in %s of a retrain", peer, survivor, state_name(step));
  reset_one_die(peer);

  // the survivor cuts its session when the first HELLO of the peer arrives
  index = -1;
  for (int t = 0; t < 4000 && (index < 0 || cuts[survivor] == snap.cuts[survivor]); t++) begin
    tick(0);
    index = first_change(survivor, snap.mark[survivor], step, StateHello);
  end
  show_changes(survivor, snap.mark[survivor]);
  checks++;
  if (index < 0 || changes_into(survivor, snap.mark[survivor], StateBackoff) != 0)
    fail($sformatf("die %0d: no restart from %s", survivor, state_name(step)));
  checks++;
  if (sideband_sent(
          peer, MessageHello
      ) == hellos || sideband_last(
          peer, MessageHello
      ) [MessageSession] !== 1'b0)
    fail($sformatf("die %0d: no HELLO without a session after its reset", peer));
  checks++;
  if (cuts[survivor] == snap.cuts[survivor] || irq[survivor] !== 1'b1)
    fail($sformatf("die %0d: no interrupt for the loss", survivor));
  reg_read(survivor, RegErrStatus, status);
  checks++;
  if (!status[ErrSessionLost] || status[ErrLinkFailed])
    fail($sformatf("die %0d: ERR_STATUS 0x%03h after the peer reset", survivor, status));
  begin
    logic [31:0] lost, count;
    lost = 0;
    for (int c = 0; c < 4; c++) begin
      read_count(survivor, CountLoss0 + c, count);
      lost += count;
    end
    checks++;
    if (lost <= snap.lost[survivor])
      fail($sformatf("die %0d: no loss counter counted the cut", survivor));
  end
  wait_both_active(40000);
  expect_new_sessions(snap.sessions);
  $display("die %0d: %0d LOSS messages sent since the peer reset, last HELLO 0x%016h", survivor,
           sideband_sent(survivor, MessageLoss) - losses, sideband_last(survivor, MessageHello));
  checks++;
  if (sideband_last(survivor, MessageHello) [MessageSession] !== 1'b0)
    fail($sformatf("die %0d: HELLO with a session after the cut", survivor));
  for (int d = 0; d < 2; d++) begin
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
    reg_write(d, RegErrStatus, '1);
  end
endtask

task automatic test_train_fail();
  // one bit per case: a lane test failed once in a retrain, every lane test failed, a peer reset in the
  // lane test, a peer reset in the lane report, a lane skewed beyond three words, a link up failed once in a
  // retrain, every link up failed, a peer held in reset through the lane test
  int cases, skew_words, period;
  bit failed_any;
  cases = 'hFF;
  skew_words = 12;
  void'($value$plusargs("cases=%h", cases));
  void'($value$plusargs("skew_words=%d", skew_words));
  check_messages = $test$plusargs("check_messages");
  planned = 20 * $countones(cases);
  failed_any = 1'b0;
  fault_start();

  // the words of the lane test lost once
  if (cases[0]) begin
    fail_snapshot_t snap;
    int requester;
    $display("case: words of one lane test lost in a retrain, cycle %0d", cycle);
    fail_snapshot(snap);
    lane_tests_lost = '{1, 1};
    request_retrain(snap, requester);
    tick(0, 200);
    wait_both_active(20000);
    expect_retrain_kept(snap, StateLaneTest);
    expect_message(requester, MessageRetrain, snap.retrain_messages[requester], CauseRegister);
    tick(0, 2000);
  end

  // the words of every lane test lost
  if (cases[1]) begin
    fail_snapshot_t snap;
    int die, requester;
    $display("case: words of every lane test lost, cycle %0d", cycle);
    fail_snapshot(snap);
    watch_failed = 1'b1;
    lane_tests_lost = '{MaxAttempts, MaxAttempts};
    request_retrain(snap, requester);
    expect_link_failed(snap, StateLaneTest, TimeoutLaneTest, 80000, die);
    lane_tests_lost = '{0, 0};
    recover_failed(snap);
    watch_failed = 1'b0;
    failed_any   = 1'b1;
    tick(0, 2000);
  end

  if (cases[2]) begin
    $display("case: peer reset in the lane test, cycle %0d", cycle);
    peer_reset_in(StateLaneTest);
    failed_any = 1'b1;
    tick(0, 2000);
  end

  if (cases[3]) begin
    $display("case: peer reset in the lane report, cycle %0d", cycle);
    peer_reset_in(StateLaneReport);
    failed_any = 1'b1;
    tick(0, 2000);
  end

  // one mapped lane of one direction skewed beyond three words: the watchdog retrains, deskew never ends
  if (cases[4]) begin
    fail_snapshot_t snap;
    int die, dir, lane, first, index;
    longint start;
    logic [31:0] tx;
    $display("case: lane skewed beyond three words, cycle %0d", cycle);
    period = 400 + int'(rng.draw() % 400);
    for (int d = 0; d < 2; d++) reg_write(d, RegWatchdogPeriod, 32'(period));
    fail_snapshot(snap);
    watch_failed = 1'b1;
    dir = int'(rng.draw() % 2);
    reg_read(dir, RegTxLanes, tx);
    lane  = used_lane(tx[17:0], int'(rng.draw() % LogicalLanes));
    start = cycle;
    phy_skew(dir, lane, skew_words);
    $display("direction %0d: lane %0d %0d words late at cycle %0d, watchdog period %0d", dir, lane,
             skew_words, cycle, period);
    expect_link_failed(snap, StateDeskew, TimeoutDeskew, 80000, die);

    // the first retrain follows the watchdog period
    first = -1;
    for (int d = 0; d < 2; d++) begin
      index = first_change(d, snap.mark[d], StateActive, StateHello);
      if (index >= 0 && (first < 0 || state_changes[d][index].cycle < first))
        first = int'(state_changes[d][index].cycle);
      expect_count(d, CountRetrains, snap.retrains[d], 1, 1, "retrains");
    end
    $display("first retrain %0d cycles after the skew", first - start);
    if (check_messages) begin
      checks++;
      if (sideband_requests(
              0, MessageRetrain
          ) == snap.retrain_messages[0] && sideband_requests(
              1, MessageRetrain
          ) == snap.retrain_messages[1])
        fail("no RETRAIN message after the skew");
    end
    for (int d = 0; d < 2; d++)
    if (sideband_requests(d, MessageRetrain) != snap.retrain_messages[d])
      expect_message(d, MessageRetrain, snap.retrain_messages[d], CauseWatchdog);
    checks++;
    if (first < 0 || first - start < period - 8 || first - start > period + 200)
      fail($sformatf("retrain %0d cycles after the skew, watchdog period %0d", first - start, period
           ));
    phy_skew(dir, lane, 0);
    for (int d = 0; d < 2; d++) reg_write(d, RegWatchdogPeriod, 32'd1024);
    recover_failed(snap);
    watch_failed = 1'b0;
    failed_any   = 1'b1;
    tick(0, 2000);
  end

  // every LINK_UP message of one direction dropped in the first attempt of a retrain
  if (cases[5]) begin
    fail_snapshot_t snap;
    int dir, dropped, requester;
    bit seen;
    $display("case: link up failed once in a retrain, cycle %0d", cycle);
    fail_snapshot(snap);
    dir = int'(rng.draw() % 2);
    dropped = sideband_dropped(dir);
    sideband_faults(dir, 16'(1 << MessageLinkUp), '0);
    request_retrain(snap, requester);
    wait_link_state(0, StateBackoff, 20000, seen);
    wait_link_state(1, StateBackoff, 4000, seen);
    sideband_faults(dir, '0, '0);
    $display("direction %0d: %0d LINK_UP messages dropped", dir, sideband_dropped(dir) - dropped);
    checks++;
    if (sideband_dropped(dir) == dropped) fail("no LINK_UP message was dropped");
    wait_both_active(20000);
    expect_retrain_kept(snap, StateLinkUp);
    expect_message(requester, MessageRetrain, snap.retrain_messages[requester], CauseRegister);
    tick(0, 2000);
  end

  // every LINK_UP message of one direction corrupted
  if (cases[6]) begin
    fail_snapshot_t snap;
    int die, dir, corrupted, requester;
    $display("case: every link up failed, cycle %0d", cycle);
    fail_snapshot(snap);
    watch_failed = 1'b1;
    dir = int'(rng.draw() % 2);
    corrupted = sideband_corrupted(dir);
    sideband_faults(dir, '0, 16'(1 << MessageLinkUp));
    request_retrain(snap, requester);
    expect_link_failed(snap, StateLinkUp, TimeoutLinkUp, 80000, die);
    sideband_faults(dir, '0, '0);
    corrupted = sideband_corrupted(dir) - corrupted;
    $display("direction %0d: %0d LINK_UP messages corrupted", dir, corrupted);
    checks++;
    if (corrupted == 0) fail("no LINK_UP message was corrupted");
    expect_count(1 - dir, CountSideband, snap.sideband[1-dir], corrupted, 1000000,
                 "dropped sideband messages");
    expect_reg(1 - dir, RegErrStatus, 32'h1 << ErrSideband, 32'h1 << ErrSideband,
               "sideband error bit");
    recover_failed(snap);
    watch_failed = 1'b0;
    failed_any   = 1'b1;
    tick(0, 2000);
  end

  // one die held in reset through the lane test of the other, which fails its attempts with the session held
  if (cases[7]) begin
    fail_snapshot_t snap;
    int survivor, peer, requester, hellos, index;
    bit seen;
    logic [31:0] status, lost, count;
    $display("case: peer held in reset through the lane test, cycle %0d", cycle);
    fail_snapshot(snap);
    survivor = int'(rng.draw() % 2);
    peer = 1 - survivor;
    hellos = sideband_sent(peer, MessageHello);
    request_retrain(snap, requester);
    wait_link_state(survivor, StateLaneTest, 20000, seen);
    checks++;
    if (!seen) fail($sformatf("die %0d never reached LANE_TEST in the retrain", survivor));
    tick(0, int'(rng.draw() % 16));
    // asserted between two edges, as a reset arrives asynchronously
    tick(peer);
    #((1000 + rng.draw() % 13000) * 1ps);
    rst_n[peer] = 1'b0;
    tbm_die_reset(peer, longint'($time), CutSlack);
    tbw_cut(peer);
    $display("die %0d held in reset from cycle %0d", peer, cycle);

    // the survivor keeps its session through the failed lane test and its backoff
    index = -1;
    for (int t = 0; t < 4000 && index < 0; t++) begin
      tick(0);
      index = first_change(survivor, snap.mark[survivor], StateBackoff, StateHello);
    end
    tick(0, 200);
    reg_read(survivor, RegStatus, status);
    checks++;
    if (index < 0 || status[4:0] != {1'b1, StateHello} || cuts[survivor] != snap.cuts[survivor])
      fail($sformatf(
           "die %0d: STATUS 0x%03h and %0d cuts after the failed lane test",
           survivor,
           status,
           cuts[survivor] - snap.cuts[survivor]
           ));
    expect_dwell(survivor, snap.mark[survivor], StateLaneTest, StateBackoff, TimeoutLaneTest);
    expect_dwell(survivor, snap.mark[survivor], StateBackoff, StateHello, TimeBackoff);
    if (peer == 0) @(negedge clk_a);
    else @(negedge clk_b);
    rst_n[peer] = 1'b1;
    $display("die %0d reset released at cycle %0d", peer, cycle);
    tick(peer, 2);
    enable_loss_irq(peer);

    // the first HELLO of the peer holds no session and cuts the survivor's
    for (int t = 0; t < 4000 && cuts[survivor] == snap.cuts[survivor]; t++) tick(0);
    show_changes(survivor, snap.mark[survivor]);
    checks++;
    if (cuts[survivor] == snap.cuts[survivor] || irq[survivor] !== 1'b1)
      fail($sformatf("die %0d: no interrupt for the loss", survivor));
    checks++;
    if (changes_between(
            survivor, snap.mark[survivor], StateLaneTest, StateBackoff
        ) != 1 || changes_into(
            survivor, snap.mark[survivor], StateFailed
        ) != 0)
      fail($sformatf("die %0d: want one failed lane test and no failed link", survivor));
    checks++;
    if (sideband_sent(
            peer, MessageHello
        ) == hellos || sideband_last(
            peer, MessageHello
        ) [MessageSession] !== 1'b0)
      fail($sformatf("die %0d: no HELLO without a session after its reset", peer));
    reg_read(survivor, RegErrStatus, status);
    checks++;
    if (!status[ErrSessionLost] || status[ErrLinkFailed])
      fail($sformatf("die %0d: ERR_STATUS 0x%03h after the peer reset", survivor, status));
    lost = 0;
    for (int c = 0; c < 4; c++) begin
      read_count(survivor, CountLoss0 + c, count);
      lost += count;
    end
    checks++;
    if (lost <= snap.lost[survivor])
      fail($sformatf("die %0d: no loss counter counted the cut", survivor));
    wait_both_active(40000);
    expect_new_sessions(snap.sessions);
    for (int d = 0; d < 2; d++) begin
      expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
      reg_write(d, RegErrStatus, '1);
    end
    failed_any = 1'b1;
    tick(0, 2000);
  end

  drain_background(150000);
  if (failed_any) expect_predicted_errors();
endtask
