localparam int RamReceive = 0;
localparam int RamIngress = 4;
localparam int RamManagerIn = 12;
localparam int RamManagerResponse = 13;
localparam int RamCount = 15;
localparam int CodeBits = 72;
localparam int TagCheckBits = 8;
localparam int DamageData = 1;
localparam int DamageTag = 2;

random_source rng_ecc;
longint ecc_base[2][RamCount];

task automatic falling_edge(input int die);
  if (die == 0) @(negedge clk_a);
  else @(negedge clk_b);
endtask

function automatic int stream_vc(input int channel);
  return HasAxi ? channel + 2 : channel;
endfunction

// distinct bits drawn from span bits starting at low
function automatic logic [511:0] ecc_mask(input int low, input int span, input int bits);
  logic [511:0] mask;
  mask = '0;
  while ($countones(mask) < bits) mask[low+int'(rng_ecc.draw()%span)] = 1'b1;
  return mask;
endfunction

// returns on a falling edge with the newest word written and not yet read, so a flip made now is seen by
// the next read of that word
task automatic find_pending(input int die, input int ram, input int limit, output int address);
  int waited;
  waited  = 0;
  address = -1;
  while (address < 0 && waited < limit) begin
    falling_edge(die);
    address = u_ecc.newest_pending(die, ram);
    waited++;
  end
  checks++;
  if (address < 0) fail($sformatf("die %0d: no pending word in ram %0d", die, ram));
endtask

task automatic wait_read(input int die, input int ram, input int address, input int reads_before,
                         input int limit);
  int waited;
  waited = 0;
  while (u_ecc.reads[die][ram][address] == reads_before && waited < limit) begin
    tick(die);
    waited++;
  end
  checks++;
  if (u_ecc.reads[die][ram][address] == reads_before)
    fail($sformatf(
         "die %0d: flipped word %0d of ram %0d not read within %0d cycles", die, address, ram, limit
         ));
endtask

task automatic wait_count_change(input int die, input int index, input logic [31:0] old,
                                 input int limit);
  logic [31:0] now;
  int waited;
  waited = 0;
  read_count(die, index, now);
  while (now == old && waited < limit) begin
    tick(die, 16);
    waited += 19;
    read_count(die, index, now);
  end
endtask

// flips bits of a pending word, low and span select the bits (span 0 for the whole word)
task automatic flip_word(input int die, input int ram, input int low, input int span,
                         input int bits, input int limit, output int address,
                         output int reads_before);
  logic [511:0] mask;
  find_pending(die, ram, limit, address);
  if (address < 0) return;
  reads_before = u_ecc.reads[die][ram][address];
  mask = ecc_mask(low, span == 0 ? u_ecc.word_width[die][ram] : span, bits);
  u_ecc.flip(die, ram, address, mask);
  $display("die %0d: %0d-bit flip in word %0d of ram %0d (%0d pending) at cycle %0d", die, bits,
           address, ram, u_ecc.pending_words(die, ram), cycle);
endtask

task automatic expect_corrected(input int die, input logic [31:0] corrected,
                                input logic [31:0] uncorrectable, input string what);
  wait_count_change(die, CountBufferCorrect, corrected, 4000);
  expect_reg(die, RegCount + 12'(4 * CountBufferCorrect), '1, corrected + 1, {
             "CNT_BUFFER_CORRECT after a single error in ", what});
  expect_reg(die, RegCount + 12'(4 * CountUncorrectable), '1, uncorrectable, {
             "CNT_UNCORRECTABLE after a single error in ", what});
  expect_reg(die, RegErrStatus, 32'h207, 32'h200, {"ERR_STATUS after a single error in ", what});
  checks++;
  if (irq[die] !== 1'b0) fail($sformatf("die %0d: interrupt after a single error", die));
  reg_write(die, RegErrStatus, '1);
endtask

// stream receive buffer: the sink is held off so that entries wait, and the newest is flipped
task automatic ecc_stream_phase(input int channel, input int receiver, input int kind);
  int sender, vc, ram, address, reads_before, bytes, qword, width, bits;
  longint beat, seen;
  bit tag;
  logic [31:0] corrected, uncorrectable, lost;
  logic [511:0] mask;
  sender = 1 - receiver;
  vc = stream_vc(channel);
  ram = RamReceive + vc;
  bits = kind >= 2 ? 2 : 1;
  tag = kind % 2 == 1;
  read_count(receiver, CountBufferCorrect, corrected);
  read_count(receiver, CountUncorrectable, uncorrectable);
  read_count(receiver, CountLoss0 + vc, lost);
  seen = tbm_stream_count(sender, channel, 9);

  sink_cfg[receiver][channel].ready_percent = 7'd0;
  tick(receiver, 200);
  find_pending(receiver, ram, 2000, address);
  if (address < 0) begin
    sink_cfg[receiver][channel].ready_percent = 7'd70;
    return;
  end

  // the write serial of the word gives the beat, counted from the first beat of the source
  reads_before = u_ecc.reads[receiver][ram][address];
  width = u_ecc.word_width[receiver][ram];
  beat = u_ecc.serial[receiver][ram][address] - ecc_base[receiver][ram];
  bytes = tbm_axis_beat_bytes(sender, channel, beat);
  checks++;
  if (bytes <= 0) begin
    fail($sformatf(
         "stream %0d to die %0d: beat %0d of the buffer word is not queued", channel, receiver, beat
         ));
    sink_cfg[receiver][channel].ready_percent = 7'd70;
    return;
  end
  qword = int'(rng_ecc.draw() % ((bytes + 7) / 8));
  mask = tag ? ecc_mask(width - TagCheckBits, TagCheckBits, bits) :
      ecc_mask(CodeBits * qword, CodeBits, bits);
  if (bits == 2) begin
    checks++;
    if (tbm_axis_damage(sender, channel, beat, tag ? DamageTag : DamageData, qword) == 0)
      fail($sformatf(
           "stream %0d to die %0d: the model refused damage at beat %0d", channel, receiver, beat));
  end
  u_ecc.flip(receiver, ram, address, mask);
  $display(
      "stream %0d to die %0d: %0d-bit flip in the %s of beat %0d (word %0d, %0d pending) at cycle %0d",
      channel, receiver, bits, tag ? "tag" : $sformatf("code of qword %0d", qword), beat, address,
      u_ecc.pending_words(receiver, ram), cycle);
  sink_cfg[receiver][channel].ready_percent = 7'd70;
  wait_read(receiver, ram, address, reads_before, 20000);

  if (bits == 1) begin
    expect_corrected(receiver, corrected, uncorrectable, $sformatf("stream buffer %0d", vc));
    expect_reg(receiver, RegCount + 12'(4 * (CountLoss0 + vc)), '1, lost,
               "channel loss counter after a single error");
    return;
  end

  // the damaged packet must reach the sink before the counters are read
  for (int waited = 0; waited < 20000 && tbm_stream_count(sender, channel, 9) == seen; waited++)
    tick(receiver);
  checks++;
  if (tbm_stream_count(sender, channel, 9) == seen)
    fail($sformatf("stream %0d to die %0d: the damaged packet was not delivered", channel, receiver
         ));
  tick(receiver, 20);
  expect_reg(receiver, RegCount + 12'(4 * CountUncorrectable), '1, uncorrectable + 1,
             "CNT_UNCORRECTABLE after a double error");
  expect_reg(receiver, RegCount + 12'(4 * (CountLoss0 + vc)), '1, lost + 1,
             "channel loss counter after a double error");
  expect_reg(receiver, RegCount + 12'(4 * CountBufferCorrect), '1, corrected,
             "CNT_BUFFER_CORRECT after a double error");
  expect_reg(receiver, RegErrStatus, 32'h7, 32'h5, "ERR_STATUS after a double error");
  expect_reg(receiver, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
  checks++;
  if (irq[receiver] !== 1'b1)
    fail($sformatf("die %0d: no interrupt for a double error in a stream buffer", receiver));
  reg_write(receiver, RegErrStatus, '1);
  tick(receiver, 4);
  checks++;
  if (irq[receiver] !== 1'b0)
    fail($sformatf("die %0d: interrupt held after ERR_STATUS was cleared", receiver));
endtask

task automatic ecc_stream();
  longint sessions[2];
  planned = 44 * Streams + (HasAxi ? 17 : 15);
  release_resets();
  check_identity();
  wait_both_active(40000);
  for (int d = 0; d < 2; d++) begin
    reg_write(d, RegErrStatus, '1);
    reg_write(d, RegIntEnable, 32'h1);
    for (int r = 0; r < RamCount; r++) ecc_base[d][r] = u_ecc.writes[d][r];
  end
  start_background();
  tick(0, 1000);
  for (int dir = 0; dir < 2; dir++) sessions[dir] = tbw_tx_stat(dir, TxSessions);

  // single data, single tag, double data, double tag on every channel, alternating the direction
  for (int c = 0; c < Streams; c++)
    for (int kind = 0; kind < 4; kind++) ecc_stream_phase(c, (c + kind) % 2, kind);

  drain_background(150000);
  for (int d = 0; d < 2; d++)
    for (int c = 0; c < Streams; c++) begin
      checks++;
      if (tbm_stream_count(d, c, 8) != 1 || tbm_stream_count(d, c, 9) != 1)
        fail($sformatf(
             "stream %0d from die %0d: %0d damaged packets predicted, %0d delivered",
             c,
             d,
             tbm_stream_count(
                 d, c, 8
             ),
             tbm_stream_count(
                 d, c, 9
             )
             ));
    end
  for (int dir = 0; dir < 2; dir++) begin
    checks++;
    if (tbw_tx_stat(dir, TxSessions) != sessions[dir])
      fail($sformatf("direction %0d: the session was cut", dir));
  end
  for (int d = 0; d < 2; d++)
    expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS at the end");
endtask

// an uncorrectable word outside the stream receive buffers cuts the session on the die that reads it
task automatic ecc_expect_loss(input int die, input logic [31:0] uncorrectable, input int prior[2],
                               input longint sessions[2], input logic [31:0] lost[2]);
  logic [31:0] status[2];
  expect_loss(prior, sessions, lost, status);
  checks++;
  if (!status[die][ErrUncorrectable]) fail($sformatf("die %0d: uncorrectable bit not set", die));
  expect_reg(die, RegCount + 12'(4 * CountUncorrectable), '1, uncorrectable + 1,
             "CNT_UNCORRECTABLE after a double error");
endtask

// a single error anywhere in the word (span 0) or in its first code, then a double error in its first
// code, which is a loss
task automatic ecc_loss_pair(input int die, input int ram, input int span, input int stall,
                             input string what);
  int address, reads_before, prior[2];
  longint sessions[2];
  logic [31:0] corrected, uncorrectable, lost[2];
  for (int bits = 1; bits <= 2; bits++) begin
    read_count(die, CountBufferCorrect, corrected);
    read_count(die, CountUncorrectable, uncorrectable);
    loss_snapshot(prior, sessions, lost);
    ecc_stall(ram, die, 1'b1);
    tick(die, stall);
    flip_word(die, ram, 0, bits == 1 ? span : CodeBits, bits, 2000, address, reads_before);
    ecc_stall(ram, die, 1'b0);
    if (address < 0) return;
    wait_read(die, ram, address, reads_before, 20000);
    if (bits == 1) expect_corrected(die, corrected, uncorrectable, what);
    else ecc_expect_loss(die, uncorrectable, prior, sessions, lost);
    tick(0, 2000);
  end
endtask

// holds off whatever drains the ram, so that its words wait
task automatic ecc_stall(input int ram, input int die, input bit on);
  if (ram >= RamIngress && ram < RamManagerIn)
    sink_cfg[1-die][(ram-RamIngress)/2].ready_percent = on ? 7'd0 : 7'd70;
  else if (ram == RamReceive) memory_cfg[die].ready_percent = on ? 7'd0 : 7'd80;
  else if (ram == RamReceive + 1) manager_cfg[die].ready_percent = on ? 7'd0 : 7'd80;
  else if (ram == RamManagerIn) memory_cfg[die].ready_percent = on ? 7'd0 : 7'd80;
  else manager_cfg[1-die].ready_percent = on ? 7'd0 : 7'd80;
endtask

task automatic ecc_ingress();
  int channel;
  planned = 68;
  fault_start();
  channel = int'(rng_ecc.draw() % Streams);
  ecc_loss_pair(0, RamIngress + 2 * channel, 0, 600, $sformatf("ingress buffer %0d", channel));
  channel = int'(rng_ecc.draw() % Streams);
  ecc_loss_pair(1, RamIngress + 2 * channel, 0, 600, $sformatf("ingress buffer %0d", channel));
  drain_background(150000);
  expect_predicted_errors();
endtask

task automatic ecc_mm_receive();
  planned = 68;
  fault_start();
  ecc_loss_pair(1, RamReceive, 0, 600, "request buffer");
  ecc_loss_pair(0, RamReceive + 1, 0, 600, "response buffer");
  drain_background(150000);
  expect_predicted_errors();
endtask

task automatic ecc_manager();
  planned = 68;
  fault_start();
  ecc_loss_pair(1, RamManagerIn, CodeBits, 300, "manager input ram");
  ecc_loss_pair(1, RamManagerResponse + int'(rng_ecc.draw() % 2), CodeBits, 1500,
                "manager response ram");
  drain_background(150000);
  expect_predicted_errors();
endtask

task automatic test_ecc();
  string part;
  rng_ecc = new(6, 7);
  if (!$value$plusargs("ecc=%s", part)) part = "stream";
  case (part)
    "stream": ecc_stream();
    "ingress": ecc_ingress();
    "mm_receive":
    if (HasAxi) ecc_mm_receive();
    else fail("no request or response buffer in this build");
    "manager":
    if (HasAxi) ecc_manager();
    else fail("no manager bridge in this build");
    default: fail($sformatf("unknown part %s of the ecc test", part));
  endcase
endtask
