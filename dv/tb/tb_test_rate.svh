localparam int MmErrors = 2;
localparam int MmReadBeats = 10;
localparam int MmFarWriteBeats = 11;
localparam int MmWriteResponses = 12;
localparam int StreamReceivedBeats = 5;
localparam int SegmentBeats = 8;
localparam int ReceiveEntries = 128;

// only whole-burst reads, whose share beside the stream is then checked as well
bit whole_share = 1'b0;

// one stream channel alone
task automatic test_goodput_one();
  real percent[2];
  int stream, window;
  stream = 0;
  window = 20000;
  void'($value$plusargs("stream=%d", stream));
  void'($value$plusargs("window=%d", window));
  if (stream >= Streams) begin
    fail($sformatf("stream %0d does not exist in this build", stream));
    return;
  end
  release_resets();
  check_identity();
  wait_both_active(40000);
  set_sinks(100);
  start_streams(1 << stream, 1000000, 64, 4096, 100);
  tick(0, 3000);
  measure(window, 1 << stream, percent);
  for (int d = 0; d < 2; d++) begin
    $display("goodput of stream %0d alone, die %0d to %0d: %0.2f%%", stream, d, 1 - d, percent[d]);
    checks++;
    if (percent[d] < 85.0)
      fail($sformatf(
           "stream %0d alone from die %0d: goodput %0.2f%% is below 85%%", stream, d, percent[d]));
  end
  stop_streams();
  wait_drained(100000);
endtask

// long INCR bursts
task automatic start_bursts(input bit is_write, input int beats, input int size, input bit whole);
  for (int d = 0; d < 2; d++) begin
    manager_cfg[d].transactions = manager_stat[d].issued + 32'd100000;
    manager_cfg[d].id_range = 6'd63;
    manager_cfg[d].valid_percent = 7'd100;
    manager_cfg[d].ready_percent = 7'd100;
    manager_cfg[d].partial_percent = 7'd0;
    manager_cfg[d].write_only = is_write;
    manager_cfg[d].read_only = !is_write;
    manager_cfg[d].incr_only = 1'b1;
    manager_cfg[d].incr_len = 8'(beats - 1);
    manager_cfg[d].incr_size = 3'(size);
    memory_cfg[d].ready_percent = 7'd100;
    memory_cfg[d].valid_percent = 7'd100;
    memory_cfg[d].max_delay = 8'd4;
    memory_cfg[d].whole_bursts = whole;
  end
endtask

// W beats of a die's writes at the far manager port, or R beats at its own subordinate port
function automatic longint burst_beats(input int die, input bit is_write);
  return tbm_mm_count(die, is_write ? MmFarWriteBeats : MmReadBeats);
endfunction

task automatic measure_bursts(input int cycles, input bit is_write, output real percent[2]);
  longint start[2];
  for (int d = 0; d < 2; d++) start[d] = burst_beats(d, is_write);
  tick(0, cycles);
  for (int d = 0; d < 2; d++) begin
    longint moved;
    moved = burst_beats(d, is_write) - start[d];
    percent[d] = cycles > 0 ? 100.0 * real'(moved) / real'(cycles) : 0.0;
    checks++;
    if (cycles <= 0 || moved == 0)
      fail($sformatf(
           "die %0d: %0d %s beats in a window of %0d cycles", d, moved, is_write ? "W" : "R", cycles
           ));
  end
endtask

// Both channels stay backlogged beside each other, so each must carry half of the payload beats.
// The slack covers the arbiter's bound of two maximum segments less two beats and the entries that
// the two receive buffers can gain or lose across the window.
task automatic check_beat_share(input int die, input string kind, input longint burst,
                                input longint stream);
  longint slack;
  real share;
  slack = 2 * (SegmentBeats - 1) + 2 * ReceiveEntries;
  share = burst + stream > 0 ? 100.0 * real'(burst) / real'(burst + stream) : 0.0;
  $display("die %0d: %s take %0.2f%% of the beats beside the stream (%0d and %0d beats)", die,
           kind, share, burst, stream);
  checks++;
  if (2 * burst < burst + stream - 2 * slack || 2 * stream < burst + stream - 2 * slack)
    fail($sformatf(
         "die %0d: %s take %0d of %0d beats beside the stream, half less %0d wanted",
         die,
         kind,
         burst,
         burst + stream,
         slack
         ));
endtask

task automatic burst_phase(input bit is_write, input int beats, input int size, input int window,
                           input bit whole);
  real alone[2], beside[2], stream[2];
  longint stream_start[2], stream_beats[2], beside_start[2], beside_beats[2];
  longint issued[2], beats_start[2], writes_start[2], errors_start[2];
  string kind;
  kind = is_write ? "writes" : whole ? "whole-burst reads" : "interleaved reads";
  for (int d = 0; d < 2; d++) begin
    issued[d] = longint'(manager_stat[d].issued);
    beats_start[d] = burst_beats(d, is_write);
    writes_start[d] = tbm_mm_count(d, MmWriteResponses);
    errors_start[d] = tbm_mm_count(d, MmErrors);
  end

  // alone, then beside stream 0 at full rate in both directions
  start_bursts(is_write, beats, size, whole);
  tick(0, 3000);
  measure_bursts(window, is_write, alone);
  start_streams(1, 1000000, 64, 4096, 100);
  tick(0, 2000);
  for (int d = 0; d < 2; d++) stream_start[d] = tbm_stream_count(d, 0, StreamReceivedBeats);
  for (int d = 0; d < 2; d++) beside_start[d] = burst_beats(d, is_write);
  fork
    measure_bursts(window, is_write, beside);
    measure(window, 1, stream);
  join
  for (int d = 0; d < 2; d++) begin
    stream_beats[d] = tbm_stream_count(d, 0, StreamReceivedBeats) - stream_start[d];
    beside_beats[d] = burst_beats(d, is_write) - beside_start[d];
  end
  stop_streams();
  stop_axi();
  wait_drained(100000);

  // a write shares the link with the stream of its own die, a read with that of the far die
  for (int d = 0; d < 2; d++) begin
    longint bursts, moved, responses;
    int sender;
    sender = is_write ? d : 1 - d;
    bursts = longint'(manager_stat[d].issued) - issued[d];
    moved = burst_beats(d, is_write) - beats_start[d];
    responses = tbm_mm_count(d, MmWriteResponses) - writes_start[d];
    $display("die %0d: %0d %s of %0d x %0d bytes, %0d beats", d, bursts, kind, beats, 1 << size,
             moved);
    $display("die %0d: %s at %0.2f%% of the raw rate alone, %0.2f%% beside a stream at %0.2f%%", d,
             kind, alone[d], beside[d], stream[sender]);
    if (!whole || whole_share) check_beat_share(d, kind, beside_beats[d], stream_beats[sender]);
    checks++;
    if (bursts == 0) fail($sformatf("die %0d: no %s issued", d, kind));
    checks++;
    if (moved != bursts * beats)
      fail($sformatf("die %0d: %0d beats for %0d %s of %0d beats", d, moved, bursts, kind, beats));
    checks++;
    if (responses != (is_write ? bursts : 0))
      fail($sformatf("die %0d: %0d B responses for %0d %s", d, responses, bursts, kind));
    checks++;
    if (tbm_mm_count(d, MmErrors) != errors_start[d] || manager_stat[d].errors != 0)
      fail($sformatf("die %0d: responses of %s differ from the model", d, kind));
    checks++;
    if (tbm_axi_outstanding(d) != 0)
      fail($sformatf("die %0d: %0d transactions left outstanding", d, tbm_axi_outstanding(d)));
  end
endtask

task automatic test_axi_rate();
  int beats, size, window;
  beats  = 128;
  size   = 5;
  window = 10000;
  void'($value$plusargs("beats=%d", beats));
  void'($value$plusargs("size=%d", size));
  void'($value$plusargs("window=%d", window));
  whole_share = $test$plusargs("whole_share");
  if (!HasAxi || beats < 1 || beats > 256 || size > 5 || beats << size > 4096) begin
    fail($sformatf("no legal burst of %0d beats of %0d bytes in this build", beats, 1 << size));
    return;
  end
  release_resets();
  check_identity();
  wait_both_active(40000);
  set_sinks(100);
  if (!whole_share) begin
    burst_phase(1'b1, beats, size, window, 1'b0);
    burst_phase(1'b0, beats, size, window, 1'b0);
  end
  burst_phase(1'b0, beats, size, window, 1'b1);
  for (int d = 0; d < 2; d++)
    $display(
        "die %0d: at most %0d reads and %0d writes outstanding",
        d,
        manager_stat[d].most_reads,
        manager_stat[d].most_writes
    );
endtask
