localparam int CountSidebandDropped = 11;
localparam int SidebandLog = 2048;
localparam int SidebandRetrain = 5;
// idle cycles before a waiting message, and the samples between two rising edges that span them: the last high
// cycle of a message, the idle cycles and the two low cycles of the next bit 0
localparam int SidebandIdle = 33;
localparam int SidebandShortestGap = SidebandIdle + 3;

// sideband messages decoded from the transmit pins of each die by the reset tree injector
int sb_messages[2] = '{0, 0};
logic [63:0] sb_log_bits[2][SidebandLog];
int sb_log_length[2][SidebandLog];
longint sb_log_start[2][SidebandLog];
bit sb_log_pulsed[2][SidebandLog];
bit sb_show = 1'b0;

// last message of each kind sent by a die without a pulse, per role (peer, retrain requester, first training)
logic [63:0] sb_reference[2][3][32];
bit sb_reference_valid[2][3][32];
int sb_requester = -1;
int sb_later_attempts = 0;
int sb_short_gaps = 0;
int sb_shortest_gap = 1000;

// requests to the sideband aim of the injector
int sb_aim_die = -1;
bit sb_aim_receive = 1'b0;
bit sb_aim_lethal = 1'b0;
bit sb_aim_high = 1'b0;
int sb_aim_bit = 0;
int sb_aim_limit = 0;
int sb_aim_pulses = 0;
int sb_aim_missed = 0;
int sb_hit_sender = 0;
int sb_hit_message = 0;
int sb_hit_bit = 0;

// crc-8 of bits 0 to 55 in sending order, polynomial 0x07, initial value 0xFF
function automatic logic [7:0] sb_crc(input logic [55:0] bits);
  logic [7:0] crc;
  logic feedback;
  crc = 8'hFF;
  for (int k = 0; k < 56; k++) begin
    feedback = crc[7] ^ bits[k];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

function automatic bit sb_good(input logic [63:0] bits, input int length);
  return length == 64 && sb_crc(bits[55:0]) == bits[63:56];
endfunction

function automatic string sb_text(input logic [63:0] bits, input int length);
  return $sformatf(
      "%0d bits 0x%016h (type %0d answer %0d session %0d mask %05h cause %0d attempt %0d, crc %s)",
      length,
      bits,
      bits[3:0],
      bits[4],
      bits[5],
      bits[23:6],
      bits[27:24],
      bits[31:28],
      sb_good(
          bits, length
      ) ? "good" : "bad"
  );
endfunction

function automatic int sb_role(input int sender);
  if (sb_requester < 0) return 2;
  return sender == sb_requester ? 1 : 0;
endfunction

// the fields that the message format defines for a message of this type
function automatic logic [63:0] sb_defined(input logic [3:0] kind);
  logic [63:0] mask;
  mask = 64'h00FF_FFFF_F000_001F;
  if (kind == 4'd1) mask[5] = 1'b1;
  if (kind == 4'd2) mask[23:6] = '1;
  if (kind == 4'd5 || kind == 4'd6) mask[27:24] = '1;
  return mask;
endfunction

function automatic void sb_record(input int sender, input logic [63:0] bits, input int length,
                                  input longint start, input int gap);
  int index;
  index = sb_messages[sender] % SidebandLog;
  sb_log_bits[sender][index] = bits;
  sb_log_length[sender][index] = length;
  sb_log_start[sender][index] = start;
  if (!sb_log_pulsed[sender][index] && sb_good(bits, length)) begin
    sb_reference[sender][sb_role(sender)][bits[4:0]] = bits;
    sb_reference_valid[sender][sb_role(sender)][bits[4:0]] = 1'b1;
    if (bits[31:28] != 4'd1) sb_later_attempts++;
  end
  // samples since the last rising edge of the sideband clock
  if (gap < sb_shortest_gap) sb_shortest_gap = gap;
  if (gap < SidebandShortestGap) begin
    sb_short_gaps++;
    $display("die %0d: sideband message %0d started %0d cycles after the last rising edge", sender,
             sb_messages[sender], gap);
  end
  if (sb_show)
    $display(
        "die %0d: sideband message %0d from cycle %0d, %s%s",
        sender,
        sb_messages[sender],
        start,
        sb_text(
            bits, length
        ),
        sb_log_pulsed[sender][index] ? ", pulsed" : ""
    );
  sb_messages[sender]++;
  sb_log_pulsed[sender][sb_messages[sender]%SidebandLog] = 1'b0;
endfunction

// cases of a pulse, by the message it hits and the die whose voted_n it pulses
localparam int SbRequestSend = 0;
localparam int SbRequestReceive = 1;
localparam int SbAnswerSend = 2;
localparam int SbTrainSend = 3;
localparam int SbTrainReceive = 4;
localparam int SbCases = 5;

int sb_case_hits[SbCases];
int sb_lethal_hits = 0;
int sb_dropped_seen = 0;
int sb_retries = 0;

function automatic string sb_case_name(input int kind);
  case (kind)
    SbRequestSend: return "RETRAIN request, sender pulsed";
    SbRequestReceive: return "RETRAIN request, active receiver pulsed";
    SbAnswerSend: return "RETRAIN answer, sender pulsed";
    SbTrainSend: return "training message, sender pulsed";
    default: return "training message, receiver pulsed";
  endcase
endfunction

task automatic sb_arm(input int die, input bit receive, input int position, input bit high,
                      input bit lethal, input int limit);
  sb_aim_receive = receive;
  sb_aim_bit = position;
  sb_aim_high = high;
  sb_aim_lethal = lethal;
  sb_aim_limit = limit;
  tree_offset_ps = 500 + int'(rng.draw() % 2500);
  sb_aim_die = die;
endtask

// Waits for the armed pulse and the end of the message that it hit, then checks that message as the far
// receiver saw it: a message that fails its crc must be dropped and counted there, and one that passes must
// hold exactly the defined fields of the message that the sender sends of that kind without a pulse.
task automatic sb_pulse_check(input int kind, input int die, input bit receive, input int prior,
                              input int missed, input logic [31:0] dropped_before, output bit hit);
  int sender, receiver, index, waited;
  logic [63:0] bits, reference, mask;
  logic [31:0] dropped_after;
  longint tx_bad, tx_order;
  bit good;
  string what;
  tx_bad   = tbw_tx_stat(die, TxBad);
  tx_order = tbw_tx_stat(die, TxSeqErrors);
  wait (sb_aim_pulses != prior);
  hit = sb_aim_missed == missed;
  if (!hit) return;
  sender   = sb_hit_sender;
  receiver = 1 - sender;
  waited   = 0;
  while (sb_messages[sender] <= sb_hit_message && waited < 2000) begin
    tick(sender);
    waited++;
  end
  checks++;
  if (sb_messages[sender] <= sb_hit_message) begin
    fail($sformatf("die %0d: the pulsed sideband message never ended", sender));
    return;
  end
  index = sb_hit_message % SidebandLog;
  bits  = sb_log_bits[sender][index];
  good  = sb_good(bits, sb_log_length[sender][index]);
  tick(receiver, 40);
  read_count(receiver, CountSidebandDropped, dropped_after);
  sb_case_hits[kind]++;
  what = $sformatf(
      "%s: die %0d pulsed at bit %0d of message %0d of die %0d",
      sb_case_name(
          kind
      ),
      die,
      sb_hit_bit,
      sb_hit_message,
      sender
  );
  $display("%s at cycle %0d, wire %s, far drop count %0d to %0d", what, cycle, sb_text(
           bits, sb_log_length[sender][index]), dropped_before, dropped_after);

  // a pulse on the die also hits the flit it sends, which costs a replay
  tx_bad_allowed[die] += tbw_tx_stat(die, TxBad) - tx_bad;
  tx_order_allowed[die] += tbw_tx_stat(die, TxSeqErrors) - tx_order;

  // The pulse clears the counters of the receiving die, so what it counts afterwards is that message.
  if (receive) begin
    checks++;
    if (!good)
      fail($sformatf("%s: the sender was not pulsed, yet its message fails the crc", what));
    checks++;
    if (dropped_after != 0)
      fail($sformatf("%s: the receiver dropped %0d messages after the pulse", what, dropped_after));
    return;
  end
  if (!good) begin
    sb_dropped_seen++;
    checks++;
    if (dropped_after == dropped_before)
      fail($sformatf("%s: a message that fails the crc was not counted as dropped", what));
    fail($sformatf("%s: the pulse changed the message on the wire", what));
    return;
  end
  checks++;
  if (!sb_reference_valid[sender][sb_role(sender)][bits[4:0]]) begin
    fail($sformatf(
         "%s: a message that passes the crc is of a kind that the sender never sent unpulsed", what
         ));
    return;
  end
  reference = sb_reference[sender][sb_role(sender)][bits[4:0]];
  mask = sb_defined(bits[3:0]);
  if ((bits & mask) != (reference & mask))
    fail($sformatf(
         "%s: the far side accepted 0x%016h, which differs from 0x%016h that the sender sends",
         what,
         bits,
         reference
         ));
endtask

task automatic check_sideband_gaps();
  checks++;
  $display("shortest sideband gap %0d cycles from a rising edge, %0d idle", sb_shortest_gap,
           sb_shortest_gap - (SidebandShortestGap - SidebandIdle));
  if (sb_short_gaps != 0)
    fail($sformatf(
         "%0d sideband messages started after fewer than %0d idle cycles",
         sb_short_gaps,
         SidebandIdle
         ));
endtask

// One-cycle pulses on voted_n of one die, aimed from the sideband pins at chosen bits of sideband messages:
// the RETRAIN request and its answer, which a die in the active state sends or receives, and the messages of
// the training steps after HELLO, on the sending and on the receiving die. Every round is a retrain under
// traffic with at most one pulse per training step.
//
// The messages of a retrain are the same in every round, so a transmitter whose shift register a pulse
// clears sends the head of the message and then zeros, and the far crc passes such a message only where the
// head alone gives a zero crc over the 56 bits. Of the 24 messages of a retrain (two roles), only the RETRAIN
// answer has such bits (24 to 28, which clear the attempt field). A random bit of a random message would
// expose the fault in about 1 pulse of 256 per message kind that has such a bit, so the sweep alone would need
// several thousand pulses. The answer pulses of every second round instead wait for a bit at which the head so
// far has a zero crc and the bit on the wire is zero, and pulse there. A cleared register then always sends a
// message that the far side accepts and that differs from the one it sends unpulsed, which the check above
// finds. The other pulses sweep every bit position of each side in turn, in both clock phases.
task automatic test_voted_sideband();
  int rounds, answer_rounds, position[2][$], limit;
  rounds = 24;
  void'($value$plusargs("sb_rounds=%d", rounds));
  planned = 30 + 8 * rounds;
  sb_case_hits = '{default: 0};
  checks++;
  if (!tree_present) begin
    fail("this build has no reset tree injector");
    return;
  end
  fault_start();
  answer_rounds = 0;

  for (int round = 0; round < rounds + 2; round++) begin
    int requester, peer, kind, die, sender, prior, missed, skip, later;
    longint start;
    logic [31:0] dropped;
    bit receive, lethal, high, hit;
    requester = round % 2;
    peer = 1 - requester;
    sb_requester = requester;
    for (int side = 0; side < 2; side++)
    if (position[side].size() == 0) begin
      for (int k = 1; k < 64; k++) position[side].push_back(k);
      position[side].shuffle();
    end

    // the RETRAIN request or its answer, armed ahead of the write; the first two rounds learn the messages
    kind   = round < 2 ? -1 : (round - 2) % 3;
    lethal = 1'b0;
    if (kind >= 0) begin
      receive = kind == SbRequestReceive;
      die = kind == SbRequestSend ? requester : peer;
      sender = receive ? requester : die;
      if (kind == SbAnswerSend) begin
        lethal = answer_rounds % 2 == 0;
        answer_rounds++;
      end
      high = !lethal && rng.chance(33);
      read_count(1 - sender, CountSidebandDropped, dropped);
      prior  = sb_aim_pulses;
      missed = sb_aim_missed;
      limit  = lethal ? 6000 : 2000;
      sb_arm(die, receive, lethal ? 1 : position[receive].pop_front(), high, lethal, limit);
    end
    start = cycle;
    later = sb_later_attempts;
    reg_write(requester, RegCtrl, 32'h7);
    if (kind >= 0) begin
      sb_pulse_check(kind, die, receive, prior, missed, dropped, hit);
      if (lethal && hit) sb_lethal_hits++;
      checks++;
      if (!hit && !lethal) fail($sformatf("round %0d: the pulse found no message to hit", round));
    end

    // a message of the training steps after HELLO, armed once the sender has sent its LANE_REPORT
    if (round >= 2) begin
      kind = round % 2 == 0 ? SbTrainSend : SbTrainReceive;
      sender = int'(rng.draw() % 2);
      receive = kind == SbTrainReceive;
      die = receive ? 1 - sender : sender;
      skip = int'(rng.draw() % 4);
      while (cycle - start < TrainLimit &&
             !(sb_messages[sender] > 0 &&
               sb_log_bits[sender][(sb_messages[sender]-1)%SidebandLog][3:0] == 4'd2 &&
               sb_log_start[sender][(sb_messages[sender]-1)%SidebandLog] > start))
      tick(0);
      for (int k = 0; k < skip; k++) begin
        int count;
        count = sb_messages[sender];
        while (sb_messages[sender] == count && cycle - start < TrainLimit) tick(0);
      end
      read_count(1 - sender, CountSidebandDropped, dropped);
      prior  = sb_aim_pulses;
      missed = sb_aim_missed;
      high   = rng.chance(33);
      sb_arm(die, receive, position[receive].pop_front(), high, 1'b0, 2000);
      sb_pulse_check(kind, die, receive, prior, missed, dropped, hit);
      checks++;
      if (!hit) fail($sformatf("round %0d: the training pulse found no message to hit", round));
    end

    // The retrain ends with every lane and the session kept. A second attempt is allowed here, so that a
    // round that needs one is reported and the rounds after it still run.
    wait_both_active(2 * TrainLimit);
    $display("round %0d: retrain from die %0d active again after %0d cycles", round, requester,
             cycle - start);
    if (sb_later_attempts != later) sb_retries++;
    checks++;
    if (cycle - start > 2 * TrainLimit)
      fail($sformatf("round %0d: the retrain took %0d cycles", round, cycle - start));
    check_lanes('0);
    tick(0, 300 + int'(rng.draw() % 300));
  end
  sb_requester = -1;

  for (int k = 0; k < SbCases; k++) begin
    $display("%s: %0d pulses", sb_case_name(k), sb_case_hits[k]);
    checks++;
    if (sb_case_hits[k] == 0) fail($sformatf("no pulse of the case %s", sb_case_name(k)));
  end
  $display("%0d answer pulses on a bit with a zero crc, %0d pulsed messages failed the crc",
           sb_lethal_hits, sb_dropped_seen);
  checks++;
  if (sb_lethal_hits == 0)
    fail("no answer pulse found a bit at which a cleared register would pass the crc");
  $display("%0d retrains needed a later attempt, %0d sideband messages of a later attempt",
           sb_retries, sb_later_attempts);
  checks++;
  if (sb_retries != 0) fail($sformatf("%0d retrains needed a second training attempt", sb_retries));
  check_sideband_gaps();
  tick(0, 2000);
  drain_background(150000);
  expect_no_loss();
endtask

// The RETRAIN request that a write of the retrain bit starts gives the register as its cause.
task automatic test_sideband_cause();
  planned = 24;
  release_resets();
  check_identity();
  wait_both_active(40000);
  for (int die = 0; die < 2; die++) begin
    int count, waited;
    logic [63:0] bits;
    count = sb_messages[die];
    reg_write(die, RegCtrl, 32'h7);
    waited = 0;
    while (sb_messages[die] == count && waited < 2000) begin
      tick(die);
      waited++;
    end
    checks++;
    if (sb_messages[die] == count) begin
      fail($sformatf("die %0d: no sideband message after the retrain bit was written", die));
      continue;
    end
    bits = sb_log_bits[die][count%SidebandLog];
    $display("die %0d: first message after the retrain bit, %s", die, sb_text(bits, 64));
    checks++;
    if (!sb_good(
            bits, sb_log_length[die][count%SidebandLog]
        ) || bits[4:0] != 5'(SidebandRetrain) || bits[27:24] != 4'd2)
      fail($sformatf(
           "die %0d: the retrain bit sent %s, a RETRAIN request with cause 2 (register) wanted",
           die,
           sb_text(
               bits, sb_log_length[die][count%SidebandLog]
           )
           ));
    wait_both_active(2 * TrainLimit);
  end
  check_sideband_gaps();
  start_streams(channel_mask_all(), 8, 64, 4096, 100);
  if (HasAxi) start_axi(20, 80, 1'b0, 8, 8);
  wait_drained(100000);
endtask
