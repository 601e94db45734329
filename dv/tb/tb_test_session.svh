localparam int WireAckAdvances = 12;
localparam int WireCreditCount = 19;
localparam int MessageLaneReport = 2;
localparam int CauseUncorrectable = 3;
localparam int StreamCredits = 127;
localparam int RequestCredits = 128;

// sideband messages played at the wire between the dies, in the direction named by the sending die
function automatic logic [63:0] sideband_request(input int kind, input logic [17:0] mask,
                                                 input int cause, input int attempt);
  logic [63:0] bits;
  bits = '0;
  bits[3:0] = 4'(kind);
  bits[23:6] = mask;
  bits[27:24] = 4'(cause);
  bits[31:28] = 4'(attempt);
  bits[63:56] = sb_crc(bits[55:0]);
  return bits;
endfunction

function automatic void sideband_inject(input int dir, input logic [63:0] message);
  if (dir == 0) begin
    g_phy[0].u_phy.sideband_inject_message = message;
    g_phy[0].u_phy.sideband_inject_wanted  = g_phy[0].u_phy.sideband_inject_wanted + 1;
  end else begin
    g_phy[1].u_phy.sideband_inject_message = message;
    g_phy[1].u_phy.sideband_inject_wanted  = g_phy[1].u_phy.sideband_inject_wanted + 1;
  end
endfunction

function automatic int sideband_injected(input int dir);
  return dir == 0 ? g_phy[0].u_phy.sideband_injected : g_phy[1].u_phy.sideband_injected;
endfunction

// requests of type t at bit t, answers at bit 16 + t
function automatic void sideband_hold(input int dir, input logic [31:0] kinds);
  if (dir == 0) g_phy[0].u_phy.sideband_hold_kinds = kinds;
  else g_phy[1].u_phy.sideband_hold_kinds = kinds;
endfunction

function automatic int sideband_held(input int dir);
  return dir == 0 ? g_phy[0].u_phy.sideband_held : g_phy[1].u_phy.sideband_held;
endfunction

function automatic int sideband_answers(input int dir, input int kind);
  return sideband_sent(dir, kind) - sideband_requests(dir, kind);
endfunction

task automatic inject_and_wait(input int dir, input logic [63:0] message, output bit done);
  int prior, waited;
  prior = sideband_injected(dir);
  sideband_inject(dir, message);
  for (waited = 0; waited < 2000 && sideband_injected(dir) == prior; waited++) tick(dir);
  done = sideband_injected(dir) != prior;
  checks++;
  if (!done) fail($sformatf("direction %0d: message 0x%016h never went out", dir, message));
  else $display("direction %0d: message 0x%016h injected by cycle %0d", dir, message, cycle);
endtask

function automatic int advertised(input int channel);
  return HasAxi && channel < 2 ? RequestCredits : StreamCredits;
endfunction

// This die takes DATA from the peer in a LINK_UP step that ends without a session, because the peer is
// reset meanwhile or, with +link_up_timeout, because the step times out. The new session must start with the
// acknowledge at 255 and every credit count at the free space, and must deliver every packet.
task automatic test_session_link_up();
  int die, peer, waited, ack, mark, prior;
  longint advances, credits[4];
  bit seen, timeout;
  die = 0;
  peer = 1;
  timeout = $test$plusargs("link_up_timeout");
  planned = 20 + 2 * Streams;
  set_sinks(100);

  // four packets of eight beats on stream 0 from reset, nine DATA flits, and the peer's LINK_UP answers held
  // so that this die stays in LINK_UP
  source_cfg[peer][0].packets = 32'd4;
  source_cfg[peer][0].min_bytes = 13'd256;
  source_cfg[peer][0].max_bytes = 13'd256;
  source_cfg[peer][0].valid_percent = 7'd100;
  sideband_hold(peer, 32'(1 << (16 + MessageLinkUp)));
  release_resets();
  check_identity();
  wait_link_state(die, StateLinkUp, 20000, seen);
  checks++;
  if (!seen) fail($sformatf("die %0d never reached LINK_UP", die));
  waited = 0;
  while (sink_stat[die][0].packets < 4 && waited < 1000) begin
    tick(die);
    waited++;
  end
  ack = int'(tbw_stat(die, WireLastAck));
  $display("die %0d: %0d packets taken in LINK_UP by cycle %0d, acknowledge %0d", die,
           sink_stat[die][0].packets, cycle, ack);
  checks++;
  if (link_state[die] != StateLinkUp || sink_stat[die][0].packets != 4 || ack == 255)
    fail($sformatf(
         "die %0d in state %0d took %0d packets before the peer reset, want LINK_UP and 4",
         die,
         link_state[die],
         sink_stat[die][0].packets
         ));

  tick(0, 200);
  advances = tbw_stat(die, WireAckAdvances);
  mark = state_changes[die].size();
  prior = cuts[peer];
  if (timeout) begin
    // the step of this die times out, and its HELLO without a session cuts the peer's
    enable_loss_irq(peer);
    watch_cuts = 1'b1;
    wait_link_state(die, StateBackoff, TimeoutLinkUp, seen);
    sideband_hold(peer, '0);
    for (waited = 0; waited < 4000 && cuts[peer] == prior; waited++) tick(0);
  end else begin
    // the peer is reset while this die is still in LINK_UP, between two edges as a reset arrives
    tick(peer);
    #4ns rst_n[peer] = 1'b0;
    tbm_die_reset(peer, longint'($time), CutSlack);
    tbw_cut(peer);
    sideband_hold(peer, '0);
    $display("die %0d reset at cycle %0d, die %0d in state %0d", peer, cycle, die, link_state[die]);
    tick(peer, 32);
    if (peer == 0) @(negedge clk_a);
    else @(negedge clk_b);
    rst_n[peer] = 1'b1;
  end
  wait_both_active(40000);
  show_changes(die, mark);
  if (timeout) begin
    checks++;
    if (first_change(die, mark, StateLinkUp, StateBackoff) < 0 || cuts[peer] == prior)
      fail($sformatf("die %0d: no LINK_UP timeout, or die %0d did not cut its session", die, peer));
  end

  // the new flit stream of this die, before any DATA of the new session
  ack = int'(tbw_stat(die, WireLastAck));
  for (int c = 0; c < 4; c++) credits[c] = tbw_stat(die, WireCreditCount + c);
  $display("die %0d: acknowledge %0d, credit counts %0d %0d %0d %0d after the new training", die,
           ack, credits[0], credits[1], credits[2], credits[3]);
  checks++;
  if (tbw_stat(die, WireAckAdvances) != advances || ack != 255)
    fail($sformatf(
         "die %0d: the new session acknowledges %0d before any DATA flit, want 255", die, ack));
  for (int c = 0; c < 4; c++) begin
    int depth;
    depth = advertised(c);
    checks++;
    if (credits[c] != depth)
      fail($sformatf(
           "die %0d: channel %0d reports a credit count of %0d at the start of the session, want %0d",
           die,
           c,
           credits[c],
           depth
           ));
  end
  for (int d = 0; d < 2; d++)
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");

  // every packet of the new session arrives
  start_streams(channel_mask_all(), 8, 256, 1024, 100);
  wait_drained(20000);
endtask

// counts that a clean flit stream leaves alone
typedef struct {
  longint tx_inverted[2];
  longint tx_bad[2];
  longint wire_inverted[2];
  longint wire_bad[2];
  logic [31:0] crc_errors[2];
} stream_snapshot_t;

task automatic stream_snapshot(output stream_snapshot_t snap);
  for (int d = 0; d < 2; d++) begin
    snap.tx_inverted[d] = tbw_tx_stat(d, TxInverted);
    snap.tx_bad[d] = tbw_tx_stat(d, TxBad);
    snap.wire_inverted[d] = tbw_stat(d, WireInverted);
    snap.wire_bad[d] = tbw_stat(d, WireBad);
    read_count(d, CountCrcErrors, snap.crc_errors[d]);
    reg_write(d, RegErrStatus, 32'h1 << ErrCrc);
  end
endtask

// every flit of the new streams has a good crc, on the transmit side, on the wire and at the receiver
task automatic expect_clean_streams(input stream_snapshot_t snap, input string what);
  logic [31:0] count, status;
  longint sent_inverted, sent_bad, seen_inverted, seen_bad;
  for (int d = 0; d < 2; d++) begin
    sent_inverted = tbw_tx_stat(d, TxInverted) - snap.tx_inverted[d];
    sent_bad = tbw_tx_stat(d, TxBad) - snap.tx_bad[d];
    seen_inverted = tbw_stat(d, WireInverted) - snap.wire_inverted[d];
    seen_bad = tbw_stat(d, WireBad) - snap.wire_bad[d];
    $display(
        "%s: die %0d sent %0d flits with an inverted crc and %0d with a bad one, wire %0d saw %0d and %0d",
        what, d, sent_inverted, sent_bad, d, seen_inverted, seen_bad);
    checks++;
    if (sent_inverted != 0 || sent_bad != 0)
      fail($sformatf("%s: die %0d sent flits with a bad crc in its new flit stream", what, d));
    checks++;
    if (seen_inverted != 0 || seen_bad != 0)
      fail($sformatf("%s: wire %0d saw flits with a bad crc in the new flit stream", what, d));
    read_count(d, CountCrcErrors, count);
    reg_read(d, RegErrStatus, status);
    checks++;
    if (count != snap.crc_errors[d] || status[ErrCrc])
      fail($sformatf(
           "%s: die %0d counted %0d crc errors, crc error bit %0d, in the new flit stream",
           what,
           d,
           count - snap.crc_errors[d],
           status[ErrCrc]
           ));
  end
endtask

// Cuts outside the flit stream: a LOSS from the peer while both dies run the lane test of a retrain (case bit
// 0), and a link that fails with the session held and trains again on a retrain write (case bit 1). The flit
// stream after each must carry only good flits.
task automatic test_session_cut_crc();
  stream_snapshot_t snap;
  int prior[2], waited[2], mark, cases;
  longint sessions[2];
  logic [31:0] lost[2];
  logic [63:0] attempt;
  bit seen, done;
  cases = 3;
  void'($value$plusargs("cases=%h", cases));
  planned = 6 + (cases[0] ? 28 : 0) + (cases[1] ? 26 : 0);
  release_resets();
  check_identity();
  wait_both_active(40000);
  for (int d = 0; d < 2; d++) enable_loss_irq(d);
  watch_cuts = 1'b1;
  set_sinks(100);

  // a LOSS from die 1 reaches die 0 in the lane test, whose words are lost so that it lasts
  if (cases[0]) begin
    loss_snapshot(prior, sessions, lost);
    mark = state_changes[0].size();
    lane_tests_lost = '{1, 1};
    reg_write(0, RegCtrl, 32'h7);
    wait_link_state(0, StateLaneTest, 4000, seen);
    wait_link_state(1, StateLaneTest, 4000, seen);
    checks++;
    if (link_state[0] != StateLaneTest || link_state[1] != StateLaneTest)
      fail("the dies were not both in LANE_TEST");
    stream_snapshot(snap);
    attempt = sideband_last(1, MessageHello);
    inject_and_wait(1, sideband_request(MessageLoss, '0, CauseUncorrectable, int'(attempt[31:28])),
                    done);
    waited[0] = 0;
    while (cuts[0] == prior[0] && waited[0] < 2000) begin
      tick(0);
      waited[0]++;
    end
    show_changes(0, mark);
    checks++;
    if (cuts[0] == prior[0] || first_change(0, mark, StateLaneTest, StateHello) < 0)
      fail("die 0: no cut from LANE_TEST after the LOSS");
    wait_both_active(40000);
    tick(0, 400);
    expect_clean_streams(snap, "LOSS in the lane test");
    new_session_traffic(sessions);
  end

  // the link fails while the session is held, then a retrain write trains it
  if (cases[1]) begin
    loss_snapshot(prior, sessions, lost);
    reg_write(0, RegCtrl, 32'h7);
    wait_link_state(0, StateHello, 4000, seen);
    wait_link_state(1, StateHello, 4000, seen);
    stuck_zero[0] = 18'h7 << 4;
    $display("direction 0: lanes %05h stuck at zero at cycle %0d", stuck_zero[0], cycle);
    fork
      wait_state(0, StateFailed, 60000, waited[0]);
      wait_state(1, StateFailed, 60000, waited[1]);
    join
    checks++;
    if (waited[0] < 0 || waited[1] < 0 || cuts[0] == prior[0] || cuts[1] == prior[1])
      fail("the link did not fail with a cut on both dies");
    $display("link failed on both dies at cycle %0d", cycle);

    // A die that fails in LANE_REPORT may already send the flits of the next step, whose cut inverts
    // their crcs, so the new stream is counted from here.
    tick(0, 100);
    stream_snapshot(snap);
    stuck_zero[0] = '0;
    reg_write(0, RegCtrl, 32'h7);
    reg_write(1, RegCtrl, 32'h7);
    wait_both_active(40000);
    tick(0, 400);
    expect_clean_streams(snap, "failed link");
    new_session_traffic(sessions);
  end
endtask

// a little traffic in both directions of a new session
task automatic new_session_traffic(input longint sessions[2]);
  start_streams(channel_mask_all(), 4, 64, 1024, 100);
  expect_new_sessions(sessions);
  wait_drained(20000);
  for (int d = 0; d < 2; d++) begin
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
    reg_write(d, RegErrStatus, '1);
  end
endtask

// The first attempt of a retrain fails in DESKEW after the masks were exchanged. In the HELLO step of the
// next attempt die 0 receives a LANE_REPORT request of die 1 from the failed attempt, with a mask that no
// longer holds, and in LANE_REPORT die 1 holds its own request back for a while. Die 0 must drop and count
// the old request, wait in LANE_REPORT for die 1's report of this attempt and take its mask.
task automatic test_session_report();
  logic [63:0] old, stale;
  logic [31:0] dropped, count, tx;
  int mark[2], answers, held, waited, lane;
  longint released;
  bit seen, done;
  planned = 38;
  release_resets();
  check_identity();
  wait_both_active(40000);
  set_sinks(100);
  for (int d = 0; d < 2; d++) mark[d] = state_changes[d].size();

  // a lane of direction 0 skewed beyond three words fails the deskew of die 1
  reg_read(0, RegTxLanes, tx);
  lane = used_lane(tx[17:0], 5);
  reg_write(0, RegCtrl, 32'h7);
  wait_link_state(0, StateHello, 1000, seen);
  phy_skew(0, lane, 12);
  wait_link_state(1, StateBackoff, 12000, seen);
  wait_link_state(0, StateBackoff, 4000, seen);
  phy_skew(0, lane, 0);
  tick(0, 2);
  for (int d = 0; d < 2; d++) begin
    checks++;
    if (first_change(d, mark[d], StateDeskew, StateBackoff) < 0)
      fail($sformatf("die %0d: the first attempt of the retrain did not fail in DESKEW", d));
  end

  // die 1's request of the failed attempt, with a spare lane gone from its mask
  old = sideband_request_last(1, MessageLaneReport);
  checks++;
  if (!sb_good(old, 64) || old[4:0] != 5'(MessageLaneReport))
    fail($sformatf("die 1: LANE_REPORT request 0x%016h is not a well-formed request", old));
  stale = old;
  stale[23:6] = old[23:6] & ~18'h20000;
  stale[63:56] = sb_crc(stale[55:0]);
  sideband_hold(1, 32'(1 << MessageLaneReport));
  wait_link_state(0, StateHello, 2000, seen);
  read_count(0, CountSideband, dropped);
  inject_and_wait(1, stale, done);
  checks++;
  if (link_state[0] != StateHello)
    fail("die 0 left HELLO before the old LANE_REPORT request had arrived");
  tick(0, 40);
  read_count(0, CountSideband, count);
  $display("die 0: %0d sideband messages dropped after the old request, %0d before", count,
           dropped);
  checks++;
  if (count != dropped + 1)
    fail($sformatf(
         "die 0: the LANE_REPORT request received in HELLO moved the drop count by %0d, want 1",
         count - dropped
         ));

  // die 0's own request is answered while die 1's requests are held back
  wait_link_state(0, StateLaneReport, 4000, seen);
  answers = sideband_answers(1, MessageLaneReport);
  for (waited = 0; waited < 2000 && sideband_answers(1, MessageLaneReport) == answers; waited++)
    tick(0);
  tick(0, 40);
  released = cycle;
  held = sideband_held(1);
  sideband_hold(1, '0);
  $display("die 0: LANE_REPORT request answered, die 1's requests released at cycle %0d", released);
  checks++;
  if (!seen || link_state[0] != StateLaneReport || held == 0)
    fail($sformatf(
         "die 0 in state %0d once its LANE_REPORT request was answered, %0d requests of die 1 held back",
         link_state[0],
         held
         ));

  // the second attempt goes on with die 1's report of this attempt
  wait_both_active(2 * TrainLimit);
  for (int d = 0; d < 2; d++) begin
    int index, backoffs;
    show_changes(d, mark[d]);
    backoffs = changes_into(d, mark[d], StateBackoff);
    index = first_change(d, mark[d], StateLaneReport, StateDeskew);
    if (index >= 0) index = first_change(d, index + 1, StateLaneReport, StateDeskew);
    checks++;
    if (backoffs != 1 || index < 0 || d == 0 && state_changes[d][index].cycle < released)
      fail($sformatf(
           "die %0d: want a second attempt that leaves LANE_REPORT after die 1's report", d));
  end
  check_lanes('0);
  read_count(0, CountSideband, count);
  checks++;
  if (count != dropped + 1)
    fail($sformatf(
         "die 0: %0d sideband messages dropped in the second attempt, want 1", count - dropped));
  expect_reg(0, RegErrStatus, 32'h1 << ErrSessionLost, '0, "session-lost bit");

  start_streams(channel_mask_all(), 4, 64, 1024, 100);
  wait_drained(20000);
endtask
