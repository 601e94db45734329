// waits until the receive buffer takes no entry for a while, and returns the words it holds
task automatic wait_buffer_settled(input int die, input int ram, input int limit, output int held,
                                   output bit settled);
  longint last_writes;
  int quiet, waited;
  quiet = 0;
  waited = 0;
  last_writes = u_ecc.writes[die][ram];
  while (quiet < 1500 && waited < limit) begin
    tick(die, 10);
    waited += 10;
    if (u_ecc.writes[die][ram] == last_writes) quiet += 10;
    else quiet = 0;
    last_writes = u_ecc.writes[die][ram];
  end
  held = u_ecc.pending_words(die, ram);
  settled = quiet >= 1500;
endtask

// a stream sink held stalled across two losses in a row: the first cut leaves room in the receive buffer,
// the new session fills it, and the second cut must find the reserved entry for its abort marker
task automatic test_stall_losses();
  int receiver, sender, channel, vc, ram, target, waited, held[4], ok_count;
  int prior[2];
  longint sessions[2], aborted, written;
  logic [31:0] lost[2], status[2], channel_lost[3];
  bit settled, ok;
  planned = 50;
  fault_start();
  receiver = int'(rng.draw() % 2);
  sender   = 1 - receiver;
  channel  = int'(rng.draw() % Streams);
  void'($value$plusargs("stall_channel=%d", channel));
  vc = stream_vc(channel);
  ram = RamReceive + vc;
  aborted = tbm_stream_count(sender, channel, 3);
  read_count(receiver, CountLoss0 + vc, channel_lost[0]);
  $display("stream %0d to die %0d stalled at cycle %0d", channel, receiver, cycle);

  // first loss, a reset of the sender while the buffer is partly filled
  sink_cfg[receiver][channel].ready_percent = 7'd0;
  target = 16 + int'(rng.draw() % 64);
  waited = 0;
  while (u_ecc.pending_words(
      receiver, ram
  ) < target && waited < 20000) begin
    tick(receiver);
    waited++;
  end
  held[0] = u_ecc.pending_words(receiver, ram);
  checks++;
  if (held[0] < target) fail($sformatf("receive buffer holds %0d words, not %0d", held[0], target));
  loss_snapshot(prior, sessions, lost);
  reset_one_die(sender);
  waited = 0;
  while (cuts[receiver] == prior[receiver] && waited < 20000) begin
    tick(0);
    waited++;
  end
  checks++;
  if (cuts[receiver] == prior[receiver])
    fail($sformatf("die %0d did not see the reset of die %0d as a loss", receiver, sender));
  tick(receiver, 20);
  held[1] = u_ecc.pending_words(receiver, ram);
  wait_both_active(40000);
  expect_new_sessions(sessions);
  reg_write(receiver, RegErrStatus, '1);
  read_count(receiver, CountLoss0 + vc, channel_lost[1]);
  checks++;
  if (channel_lost[1] == channel_lost[0])
    fail($sformatf("die %0d: the first cut did not count a loss of channel %0d", receiver, vc));

  // the new session fills what the first cut left free, less the reserved entry
  wait_buffer_settled(receiver, ram, 40000, held[2], settled);
  checks++;
  if (!settled) fail("the stalled receive buffer kept taking entries");
  checks++;
  if (held[2] <= held[1])
    fail($sformatf("the new session wrote nothing into the stalled buffer (%0d words)", held[2]));
  $display("stalled buffer: %0d words at the first cut, %0d after it, %0d when full again",
           held[0], held[1], held[2]);

  // second loss, a double error in a replayed word from the sender
  ok_count = 0;
  loss_snapshot(prior, sessions, lost);
  written = u_ecc.writes[receiver][ram];
  replayed_upset(sender, 2, ok);
  if (ok) ok_count++;
  checks++;
  if (!ok) fail("the second loss could not be made");
  expect_loss(prior, sessions, lost, status);
  held[3] = u_ecc.pending_words(receiver, ram);
  $display("stalled buffer: %0d words after the second cut, %0d written at the cut", held[3],
           u_ecc.writes[receiver][ram] - written);
  checks++;
  if (held[3] != held[2] + 1)
    fail($sformatf(
         "the second cut left %0d words in the full buffer of %0d, so no abort marker was stored",
         held[3],
         held[2]
         ));
  read_count(receiver, CountLoss0 + vc, channel_lost[2]);
  checks++;
  if (channel_lost[2] == channel_lost[1])
    fail($sformatf("die %0d: the second cut did not count a loss of channel %0d", receiver, vc));

  // still stalled in the third session, the full buffer takes nothing
  tick(receiver, 3000);
  checks++;
  if (u_ecc.pending_words(receiver, ram) != held[3])
    fail($sformatf(
         "the full buffer took entries in the new session (%0d words, %0d after the cut)",
         u_ecc.pending_words(
             receiver, ram
         ),
         held[3]
         ));

  // released: each packet is whole, or closed with the abort beat at a cut
  sink_cfg[receiver][channel].ready_percent = 7'd70;
  $display("stream %0d to die %0d released at cycle %0d", channel, receiver, cycle);
  tick(0, 5000);
  drain_background(150000);
  aborted = tbm_stream_count(sender, channel, 3) - aborted;
  $display("stream %0d to die %0d: %0d packets closed with the abort beat after the release",
           channel, receiver, aborted);
  checks++;
  if (aborted < 2)
    fail($sformatf("%0d packets of the stalled stream ended with the abort beat, not 2", aborted));
endtask
