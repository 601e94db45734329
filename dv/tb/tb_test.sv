`timescale 1ns / 1ps

module tb_test #(
    parameter int Streams = 2,
    parameter bit HasAxi  = 1'b1
) (
    output logic                      [1:0]                         clk,
    output logic                      [1:0]                         rst_n,
    output logic                      [1:0]                         apb_psel,
    output logic                      [1:0]                         apb_penable,
    output logic                      [1:0]                         apb_pwrite,
    output logic                      [1:0][                  11:0] apb_paddr,
    output logic                      [1:0][                  31:0] apb_pwdata,
    output logic                      [1:0][                   3:0] apb_pstrb,
    input  logic                      [1:0][                  31:0] apb_prdata,
    input  logic                      [1:0]                         apb_pready,
    input  logic                      [1:0]                         apb_pslverr,
    output logic                      [1:0][  tb_pkg::PhyLanes-1:0] stuck_zero,
    output logic                      [1:0][  tb_pkg::PhyLanes-1:0] stuck_one,
    output logic                      [1:0][                  31:0] error_ppm,
    output tb_pkg::axis_source_cfg_t  [1:0][tb_pkg::MaxStreams-1:0] source_cfg,
    input  tb_pkg::axis_source_stat_t [1:0][tb_pkg::MaxStreams-1:0] source_stat,
    output tb_pkg::axis_sink_cfg_t    [1:0][tb_pkg::MaxStreams-1:0] sink_cfg,
    input  tb_pkg::axis_sink_stat_t   [1:0][tb_pkg::MaxStreams-1:0] sink_stat,
    output tb_pkg::axi_manager_cfg_t  [1:0]                         manager_cfg,
    input  tb_pkg::axi_manager_stat_t [1:0]                         manager_stat,
    output tb_pkg::axi_memory_cfg_t   [1:0]                         memory_cfg,
    input  logic                      [1:0][                  31:0] bench_errors,
    output logic                      [1:0]                         shared_ready
);
  import tb_pkg::*;

  random_source rng;
  random_source rng_phase;
  random_source rng_ready_a;
  random_source rng_ready_b;

  localparam logic [17:0] AllLanes = 18'h3FFFF;

  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  longint cycle = 0;
  int failures = 0;
  int checks = 0;
  bit allow_bad_flits = 1'b0;
  string test_name;

  assign clk = {clk_b, clk_a};

  // clocks
  initial begin
    forever #(ClockPeriod / 2) clk_a = ~clk_a;
  end

  initial begin
    int phase_ps;
    rng_phase = new(6, 1);
    phase_ps  = int'(rng_phase.draw() % 15625);
    void'($value$plusargs("phase_ps=%d", phase_ps));
    $display("die clock phase offset %0d ps", phase_ps);
    #(phase_ps * 1ps);
    forever #(ClockPeriod / 2) clk_b = ~clk_b;
  end

  always @(posedge clk_a) cycle <= cycle + 1;

  // one ready pattern for every sink of a die in external mode
  logic ready_a = 1'b0;
  logic ready_b = 1'b0;

  assign shared_ready = {ready_b, ready_a};

  always @(posedge clk_a) ready_a <= rng_ready_a.chance(50);
  always @(posedge clk_b) ready_b <= rng_ready_b.chance(50);

  // watchdog
  initial begin
    longint limit;
    limit = 200000;
    void'($value$plusargs("cycles=%d", limit));
    repeat (limit) @(posedge clk_a);
    $error("TEST FAILED: watchdog expired after %0d cycles in test %s", limit, test_name);
    $finish;
  end

  // helpers
  task automatic tick(input int die, input int count = 1);
    repeat (count) begin
      if (die == 0) @(posedge clk_a);
      else @(posedge clk_b);
    end
  endtask

  task automatic fail(input string message);
    failures++;
    $display("Error: %s", message);
  endtask

  task automatic apb_access(input int die, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit slverr);
    tick(die);
    apb_psel[die] <= 1'b1;
    apb_penable[die] <= 1'b0;
    apb_pwrite[die] <= write;
    apb_paddr[die] <= addr;
    apb_pwdata[die] <= wdata;
    apb_pstrb[die] <= 4'hF;
    tick(die);
    apb_penable[die] <= 1'b1;
    do tick(die); while (apb_pready[die] !== 1'b1);
    rdata  = apb_prdata[die];
    slverr = apb_pslverr[die];
    apb_psel[die] <= 1'b0;
    apb_penable[die] <= 1'b0;
  endtask

  task automatic reg_read(input int die, input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(die, 1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("die %0d: PSLVERR on a read of 0x%03h", die, addr));
  endtask

  task automatic reg_write(input int die, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    apb_access(die, 1'b1, addr, data, unused, slverr);
    if (slverr) fail($sformatf("die %0d: PSLVERR on a write of 0x%03h", die, addr));
  endtask

  task automatic expect_reg(input int die, input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(die, addr, data);
    checks++;
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "die %0d: %s reads 0x%08h, want 0x%08h under mask 0x%08h", die, what, data, value, mask
           ));
  endtask

  task automatic wait_active(input int die, input int limit, output int waited);
    logic [31:0] status;
    waited = 0;
    forever begin
      reg_read(die, RegStatus, status);
      if (status[3:0] == StateActive) break;
      tick(die, 16);
      waited += 19;
      if (waited > limit) begin
        waited = -1;
        break;
      end
    end
  endtask

  task automatic wait_both_active(input int limit);
    int waited[2];
    fork
      wait_active(0, limit, waited[0]);
      wait_active(1, limit, waited[1]);
    join
    for (int d = 0; d < 2; d++) begin
      checks++;
      if (waited[d] < 0) fail($sformatf("die %0d: link not active within %0d cycles", d, limit));
      else $display("die %0d: link active after %0d cycles (cycle %0d)", d, waited[d], cycle);
    end
  endtask

  task automatic check_identity();
    for (int d = 0; d < 2; d++) begin
      expect_reg(d, RegId, '1, IdValue, "ID");
      expect_reg(d, RegVersion, 32'h1FF, HasAxi ? 32'h001 : 32'h101, "VERSION");
    end
  endtask

  task automatic check_lanes(input logic [1:0][17:0] broken);
    for (int dir = 0; dir < 2; dir++) begin
      expect_reg(1 - dir, RegRxLanes, 32'h3FFFF, 32'(AllLanes & ~broken[dir]), "RX_LANES");
      expect_reg(dir, RegTxLanes, 32'h3FFFF, 32'(AllLanes & ~broken[dir]), "TX_LANES");
    end
    for (int d = 0; d < 2; d++)
      expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
  endtask

  // stream control
  function automatic int channel_mask_all();
    return (1 << Streams) - 1;
  endfunction

  task automatic start_streams(input int channels, input int packets, input int min_bytes,
                               input int max_bytes, input int valid_percent);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < Streams; c++)
        if (channels >> c & 1) begin
          source_cfg[d][c].packets = source_cfg[d][c].packets + 32'(packets);
          source_cfg[d][c].min_bytes = 13'(min_bytes);
          source_cfg[d][c].max_bytes = 13'(max_bytes);
          source_cfg[d][c].valid_percent = 7'(valid_percent);
        end
  endtask

  task automatic stop_streams();
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < Streams; c++)
        if (source_cfg[d][c].packets > source_stat[d][c].packets + 1)
          source_cfg[d][c].packets = source_stat[d][c].packets + 1;
  endtask

  task automatic set_sinks(input int ready_percent);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < MaxStreams; c++) begin
        sink_cfg[d][c].ready_percent = 7'(ready_percent);
        sink_cfg[d][c].external = 1'b0;
      end
  endtask

  function automatic bit streams_drained();
    for (int d = 0; d < 2; d++)
    for (int c = 0; c < Streams; c++)
    if (source_stat[d][c].packets < source_cfg[d][c].packets || tbm_axis_pending(d, c) != 0)
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit managers_drained();
    if (!HasAxi) return 1'b1;
    for (int d = 0; d < 2; d++)
    if (manager_stat[d].issued < manager_cfg[d].transactions ||
          manager_stat[d].completed < manager_stat[d].issued)
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (!(streams_drained() && managers_drained()) && waited < limit) begin
      tick(0, 8);
      waited += 8;
    end
    checks++;
    if (waited >= limit) begin
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < Streams; c++)
        $display(
            "die %0d stream %0d: %0d of %0d packets taken, %0d undelivered",
            d,
            c,
            source_stat[d][c].packets,
            source_cfg[d][c].packets,
            tbm_axis_pending(
                d, c
            )
        );
        if (HasAxi)
          $display(
              "die %0d manager: %0d of %0d issued, %0d completed",
              d,
              manager_stat[d].issued,
              manager_cfg[d].transactions,
              manager_stat[d].completed
          );
      end
      fail($sformatf("traffic not drained within %0d cycles", limit));
    end else begin
      $display("traffic drained at cycle %0d", cycle);
    end
  endtask

  task automatic start_axi(input int transactions, input int percent, input bit write_only,
                           input int max_length_log, input int max_delay);
    for (int d = 0; d < 2; d++) begin
      manager_cfg[d].transactions = manager_cfg[d].transactions + 32'(transactions);
      manager_cfg[d].id_range = 6'd7;
      manager_cfg[d].valid_percent = 7'(percent);
      manager_cfg[d].ready_percent = 7'(percent);
      manager_cfg[d].partial_percent = 7'd30;
      manager_cfg[d].max_length_log = 5'(max_length_log);
      manager_cfg[d].write_only = write_only;
      memory_cfg[d].ready_percent = 7'(percent);
      memory_cfg[d].valid_percent = 7'(percent);
      memory_cfg[d].max_delay = 8'(max_delay);
    end
  endtask

  // delivered bytes per direction, indexed by the sending die
  function automatic longint delivered(input int die, input int channels);
    longint total;
    total = 0;
    for (int c = 0; c < Streams; c++)
    if (channels >> c & 1) total += longint'(sink_stat[1-die][c].bytes);
    return total;
  endfunction

  task automatic measure(input int cycles, input int channels, output real percent[2]);
    longint start[2];
    for (int d = 0; d < 2; d++) start[d] = delivered(d, channels);
    tick(0, cycles);
    for (int d = 0; d < 2; d++)
      percent[d] = 100.0 * real'(delivered(d, channels) - start[d]) / (real'(cycles) * BeatBytes);
  endtask

  // reset
  task automatic release_resets();
    rst_n = 2'b00;
    tick(0, 20);
    @(negedge clk_a);
    rst_n[0] = 1'b1;
    tick(1, int'(rng.draw() % 4));
    @(negedge clk_b);
    rst_n[1] = 1'b1;
  endtask

  // tests
  task automatic test_train(input int bad_lanes);
    logic [1:0][17:0] broken;
    broken = '0;
    for (int dir = 0; dir < 2; dir++)
      while ($countones(broken[dir]) < bad_lanes) broken[dir][rng.draw()%LogicalLanes] = 1'b1;
    for (int dir = 0; dir < 2; dir++) begin
      logic [17:0] level;
      level = 18'(rng.draw());
      stuck_zero[dir] = broken[dir] & ~level;
      stuck_one[dir] = broken[dir] & level;
      $display("direction %0d: stuck at zero %05h, stuck at one %05h", dir, stuck_zero[dir],
               stuck_one[dir]);
    end
    release_resets();
    check_identity();
    wait_both_active(40000);
    check_lanes(broken);
    if (bad_lanes > 0) begin
      logic [31:0] repairs[2];
      reg_read(0, RegCount + 4 * CountRepairs, repairs[0]);
      reg_read(1, RegCount + 4 * CountRepairs, repairs[1]);
      checks++;
      if (repairs[0] == 0 || repairs[1] == 0)
        fail($sformatf("lane repair counters read %0d and %0d", repairs[0], repairs[1]));
    end
    start_streams(channel_mask_all(), 16, 64, 4096, 100);
    if (HasAxi) start_axi(40, 80, 1'b0, 8, 8);
    wait_drained(100000);
  endtask

  task automatic test_stream();
    int channels, packets, min_bytes, max_bytes, ready, valid;
    channels = channel_mask_all();
    packets = 100;
    min_bytes = 64;
    max_bytes = 4096;
    ready = 100;
    valid = 100;
    void'($value$plusargs("channels=%h", channels));
    void'($value$plusargs("packets=%d", packets));
    void'($value$plusargs("min_bytes=%d", min_bytes));
    void'($value$plusargs("max_bytes=%d", max_bytes));
    void'($value$plusargs("ready=%d", ready));
    void'($value$plusargs("valid=%d", valid));
    release_resets();
    check_identity();
    wait_both_active(40000);
    set_sinks(ready);
    start_streams(channels, packets, min_bytes, max_bytes, valid);
    wait_drained(packets * 400);
  endtask

  task automatic goodput_run(input int window, output real lower);
    real percent[2];
    set_sinks(100);
    start_streams(channel_mask_all(), 1000000, 64, 4096, 100);
    tick(0, 3000);
    measure(window, channel_mask_all(), percent);
    lower = percent[0] < percent[1] ? percent[0] : percent[1];
    $display("goodput die 0 to 1 %0.2f%%, die 1 to 0 %0.2f%%", percent[0], percent[1]);
  endtask

  task automatic test_goodput();
    real lower;
    int  window;
    window = 20000;
    void'($value$plusargs("window=%d", window));
    release_resets();
    check_identity();
    wait_both_active(40000);
    goodput_run(window, lower);
    $display("goodput %0.2f%%", lower);
    checks++;
    if (lower < 85.0) fail($sformatf("goodput %0.2f%% is below 85%%", lower));
    stop_streams();
    wait_drained(100000);
  endtask

  `include "tb_test_rate.svh"
  `include "tb_test_upset.svh"

  task automatic test_bit_errors();
    real clean, noisy;
    int window, ppm;
    logic [31:0] status;
    window = 20000;
    ppm = 2812;
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("error_ppm=%d", ppm));
    allow_bad_flits = 1'b1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    goodput_run(window, clean);
    error_ppm = {32'(ppm), 32'(ppm)};
    begin
      real percent[2];
      longint good[2], bad[2];
      for (int dir = 0; dir < 2; dir++) begin
        good[dir] = tbw_stat(dir, WireGood);
        bad[dir]  = tbw_stat(dir, WireBad);
      end
      measure(window, channel_mask_all(), percent);
      noisy = percent[0] < percent[1] ? percent[0] : percent[1];
      for (int dir = 0; dir < 2; dir++) begin
        longint g, b;
        g = tbw_stat(dir, WireGood) - good[dir];
        b = tbw_stat(dir, WireBad) - bad[dir];
        $display("direction %0d: %0d of %0d flits corrupted (%0.2f%%)", dir, b, g + b,
                 100.0 * real'(b) / real'(g + b + 1));
        checks++;
        if (b == 0) fail($sformatf("direction %0d: no flit was corrupted", dir));
      end
    end
    error_ppm = '0;
    $display("goodput %0.2f%% with bit errors, %0.2f%% error-free, ratio %0.2f%%", noisy, clean,
             100.0 * noisy / clean);
    checks++;
    if (noisy < 0.7 * clean)
      fail($sformatf("goodput with errors %0.2f%% is below 70%% of %0.2f%%", noisy, clean));
    stop_streams();
    wait_drained(100000);
    for (int d = 0; d < 2; d++) begin
      reg_read(d, RegErrStatus, status);
      checks++;
      if (status[ErrSessionLost]) fail($sformatf("die %0d: session lost under bit errors", d));
    end
  endtask

  task automatic test_axi();
    int transactions;
    transactions = 600;
    void'($value$plusargs("transactions=%d", transactions));
    release_resets();
    check_identity();
    wait_both_active(40000);
    start_axi(transactions, 80, 1'b0, 8, 64);
    wait_drained(transactions * 400);
    for (int d = 0; d < 2; d++) begin
      $display("die %0d: at most %0d reads and %0d writes outstanding, W ahead of AW on %0d writes",
               d, manager_stat[d].most_reads, manager_stat[d].most_writes, manager_stat[d].w_leads);
      checks++;
      if (manager_stat[d].most_reads != 32 || manager_stat[d].most_writes != 32 || manager_stat[d].w_leads == 0)
        fail($sformatf(
             "die %0d: the subordinate port was not driven to 32 reads and 32 writes with W ahead of AW",
             d
             ));
    end
  endtask

  task automatic test_credit_pair();
    int windows;
    longint last[2][2];
    release_resets();
    check_identity();
    wait_both_active(40000);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < 2; c++) begin
        sink_cfg[d][c].external = 1'b1;
        last[d][c] = 0;
      end
    start_streams(3, 1000000, 64, 4096, 100);
    tick(0, 2000);
    windows = 10;
    for (int w = 0; w < windows; w++) begin
      for (int d = 0; d < 2; d++)
      for (int c = 0; c < 2; c++) last[d][c] = longint'(sink_stat[d][c].bytes);
      tick(0, 1000);
      for (int d = 0; d < 2; d++)
      for (int c = 0; c < 2; c++) begin
        longint moved;
        moved = longint'(sink_stat[d][c].bytes) - last[d][c];
        checks++;
        if (moved < 6400)
          fail($sformatf(
               "window %0d: stream %0d to die %0d moved %0d bytes in 1000 cycles", w, c, d, moved));
      end
    end
    stop_streams();
    for (int d = 0; d < 2; d++) for (int c = 0; c < 2; c++) sink_cfg[d][c].external = 1'b0;
    wait_drained(100000);
  endtask

  task automatic test_pause();
    real alone[2], full[2], half[2];
    int paused;
    paused = Streams > 2 ? 2 : 1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    set_sinks(100);

    // full-rate stream alone
    start_streams(1, 1000000, 64, 4096, 100);
    tick(0, 2000);
    measure(5000, 1, alone);

    // beside a half-rate stream
    start_streams(2, 1000000, 64, 4096, 50);
    tick(0, 500);
    fork
      measure(5000, 1, full);
      measure(5000, 2, half);
    join
    for (int d = 0; d < 2; d++) begin
      $display(
          "die %0d: full-rate stream %0.2f%% alone, %0.2f%% beside a half-rate stream at %0.2f%%",
          d, alone[d], full[d], half[d]);
      checks++;
      if (full[d] + half[d] < 0.9 * alone[d])
        fail($sformatf(
             "die %0d: the link carried %0.2f%% with a half-rate stream, %0.2f%% without",
             d,
             full[d] + half[d],
             alone[d]
             ));
    end

    // beside a source paused in the middle of a packet
    if (paused != 1) start_streams(1 << paused, 1000000, 64, 4096, 100);
    for (int d = 0; d < 2; d++) begin
      while (!source_stat[d][paused].mid_packet) tick(d);
      source_cfg[d][paused].pause = 1'b1;
    end
    tick(0, 500);
    fork
      measure(5000, 1, full);
      measure(5000, 2, half);
    join
    for (int d = 0; d < 2; d++) begin
      $display("die %0d: full-rate stream %0.2f%% beside a paused source%s", d, full[d],
               paused == 1 ? "" : $sformatf(" and a half-rate stream at %0.2f%%", half[d]));
      checks++;
      if (paused == 1 ? full[d] < 0.9 * alone[d] : full[d] + half[d] < 0.9 * alone[d])
        fail($sformatf(
             "die %0d: the full-rate stream dropped to %0.2f%% from %0.2f%%", d, full[d], alone[d]
             ));
    end

    for (int d = 0; d < 2; d++) source_cfg[d][paused].pause = 1'b0;
    stop_streams();
    wait_drained(100000);
  endtask

  task automatic test_short();
    release_resets();
    check_identity();
    wait_both_active(40000);
    set_sinks(100);
    start_streams(channel_mask_all(), 400, 1, 64, 100);
    if (HasAxi) start_axi(400, 100, 1'b1, 0, 0);
    wait_drained(100000);
  endtask

  task automatic test_idle_stuck();
    int lane, waited, detect;
    logic [31:0] status, retrains[2], now;
    logic [1:0][17:0] broken;
    allow_bad_flits = 1'b1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    for (int d = 0; d < 2; d++) reg_read(d, RegCount + 4 * CountRetrains, retrains[d]);
    tick(0, 200);
    lane = int'(rng.draw() % LogicalLanes);
    broken = '0;
    broken[0][lane] = 1'b1;
    stuck_zero[0][lane] = 1'b1;
    $display("lane %0d of direction 0 stuck at zero at cycle %0d", lane, cycle);
    detect = -1;
    waited = 0;
    while (detect < 0 && waited < 4096) begin
      for (int d = 0; d < 2 && detect < 0; d++) begin
        reg_read(d, RegStatus, status);
        reg_read(d, RegCount + 4 * CountRetrains, now);
        waited += 6;
        if (status[3:0] != StateActive || now != retrains[d]) detect = waited;
      end
    end
    checks++;
    if (detect < 0 || detect > 2048)
      fail($sformatf("stuck lane detected after %0d cycles", detect));
    else $display("stuck lane detected after %0d cycles", detect);
    wait_both_active(20000 - waited);
    check_lanes(broken);
    start_streams(channel_mask_all(), 16, 64, 4096, 100);
    if (HasAxi) start_axi(40, 80, 1'b0, 8, 8);
    wait_drained(100000);
  endtask

  task automatic test_reset_first();
    logic [31:0] id[2];
    set_sinks(100);
    start_streams(channel_mask_all(), 8, 64, 4096, 100);
    if (HasAxi) start_axi(20, 100, 1'b0, 4, 4);
    rst_n = 2'b00;
    tick(0, 20);
    fork
      begin
        @(negedge clk_a);
        rst_n[0] = 1'b1;
      end
      begin
        @(negedge clk_b);
        rst_n[1] = 1'b1;
      end
      first_read(0, id[0]);
      first_read(1, id[1]);
    join
    for (int d = 0; d < 2; d++) begin
      checks++;
      if (id[d] !== IdValue)
        fail($sformatf("die %0d: ID read in the first cycle returned 0x%08h", d, id[d]));
    end
    wait_both_active(40000);
    wait_drained(100000);
  endtask

  // the access starts with reset release, so its setup phase is the first cycle
  task automatic first_read(input int die, output logic [31:0] data);
    wait (rst_n[die] === 1'b1);
    apb_psel[die] = 1'b1;
    apb_penable[die] = 1'b0;
    apb_pwrite[die] = 1'b0;
    apb_paddr[die] = RegId;
    tick(die);
    apb_penable[die] <= 1'b1;
    do tick(die); while (apb_pready[die] !== 1'b1);
    data = apb_prdata[die];
    apb_psel[die] <= 1'b0;
    apb_penable[die] <= 1'b0;
  endtask

  task automatic test_reset_die();
    logic [31:0] status;
    int waited;
    allow_bad_flits = 1'b1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    set_sinks(100);
    start_streams(channel_mask_all(), 16, 64, 4096, 100);
    if (HasAxi) start_axi(40, 80, 1'b0, 8, 8);
    wait_drained(100000);
    reg_write(0, RegErrStatus, '1);
    tbm_loss_begin();
    tick(1, 5);
    @(negedge clk_b);
    rst_n[1] = 1'b0;
    tick(1, 32);
    @(negedge clk_b);
    rst_n[1] = 1'b1;
    $display("die 1 reset released at cycle %0d", cycle);
    waited = 0;
    status = '0;
    while (!status[ErrSessionLost] && waited < 8000) begin
      reg_read(0, RegErrStatus, status);
      waited += 3;
    end
    checks++;
    if (!status[ErrSessionLost]) fail("die 0 did not see the reset of die 1 as a loss");
    wait_both_active(40000);
    tbm_loss_end();
    for (int d = 0; d < 2; d++)
      expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
    start_streams(channel_mask_all(), 16, 64, 4096, 100);
    if (HasAxi) start_axi(40, 80, 1'b0, 8, 8);
    wait_drained(100000);
  endtask

  task automatic stop_axi();
    for (int d = 0; d < 2; d++) manager_cfg[d].transactions = manager_stat[d].issued;
  endtask

  task automatic wait_state(input int die, input logic [3:0] state, input int limit,
                            output int waited);
    logic [31:0] status;
    waited = 0;
    forever begin
      reg_read(die, RegStatus, status);
      if (status[3:0] == state) break;
      tick(die, 64);
      waited += 67;
      if (waited > limit) begin
        waited = -1;
        break;
      end
    end
  endtask

  task automatic test_loss_traffic();
    logic [31:0] status;
    int waited[2];
    allow_bad_flits = 1'b1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    set_sinks(80);
    start_streams(channel_mask_all(), 1000000, 64, 4096, 100);
    if (HasAxi) start_axi(3000, 80, 1'b0, 8, 16);
    tick(0, 3000);

    // three dead lanes leave too few for any training, so the link fails and the session is cut
    tbm_loss_begin();
    stuck_zero[0] = 18'h7 << (rng.draw() % 16);
    $display("direction 0: lanes %05h stuck at zero at cycle %0d", stuck_zero[0], cycle);
    fork
      wait_state(0, StateFailed, 150000, waited[0]);
      wait_state(1, StateFailed, 150000, waited[1]);
    join
    for (int d = 0; d < 2; d++) begin
      checks++;
      if (waited[d] < 0) fail($sformatf("die %0d: link not failed within 150000 cycles", d));
      reg_read(d, RegErrStatus, status);
      checks++;
      if (!status[ErrSessionLost])
        fail($sformatf("die %0d: session-lost bit not set after the link failed", d));
    end
    $display("link failed on both dies at cycle %0d", cycle);
    tick(0, 500);

    // repaired lanes and a retrain request bring a new session
    stuck_zero[0] = '0;
    reg_write(0, RegCtrl, 32'h7);
    reg_write(1, RegCtrl, 32'h7);
    wait_both_active(40000);
    tick(0, 3000);
    tbm_loss_end();
    for (int d = 0; d < 2; d++)
      expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
    tick(0, 5000);
    stop_streams();
    if (HasAxi) stop_axi();
    wait_drained(100000);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < Streams; c++)
        $display(
            "stream %0d from die %0d: %0d packets cut, %0d lost",
            c,
            d,
            tbm_stream_count(
                d, c, 3
            ),
            tbm_stream_count(
                d, c, 4
            )
        );
  endtask

  // ending
  task automatic finish_test();
    int model_errors;
    tick(0, 100);
    for (int dir = 0; dir < 2; dir++) tbw_report(dir);
    model_errors = tbm_final();
    if (model_errors != 0)
      fail($sformatf("%0d mismatches against the reference model", model_errors));
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < Streams; c++)
      if (source_cfg[d][c].packets != 0) begin
        checks++;
        if (tbm_stream_count(d, c, 1) == 0)
          fail($sformatf("stream %0d from die %0d delivered nothing", c, d));
      end
      if (HasAxi && manager_cfg[d].transactions != 0) begin
        checks++;
        if (tbm_mm_count(d, 1) == 0 || tbm_mm_count(d, 3) == 0)
          fail($sformatf("manager of die %0d compared no response", d));
      end
      if (bench_errors[d] != 0)
        fail($sformatf("die %0d: %0d testbench checks failed", d, bench_errors[d]));
    end
    for (int dir = 0; dir < 2; dir++) begin
      checks++;
      if (tbw_stat(dir, WireGood) == 0) fail($sformatf("wire %0d: no good flit seen", dir));
      if (tbw_stat(dir, WireProtocol) != 0)
        fail($sformatf("wire %0d: protocol errors in good flits", dir));
      if (!allow_bad_flits && tbw_stat(dir, WireBad) != 0)
        fail($sformatf("wire %0d: %0d bad flits on an error-free link", dir, tbw_stat(dir, WireBad)
             ));
    end
    if (checks == 0) fail("nothing was checked");
    if (failures == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  endtask

  // reset starts high for an instant, so the asynchronous reset sees an edge
  initial begin
    rng = new(6, 0);
    rng_ready_a = new(6, 2);
    rng_ready_b = new(6, 3);
    rst_n = 2'b11;
    #1ns rst_n = 2'b00;
    apb_psel = '0;
    apb_penable = '0;
    apb_pwrite = '0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    stuck_zero = '0;
    stuck_one = '0;
    error_ppm = '0;
    source_cfg = '0;
    manager_cfg = '0;
    memory_cfg = '0;
    for (int d = 0; d < 2; d++)
    for (int c = 0; c < MaxStreams; c++)
    sink_cfg[d][c] = '{ready_percent: 7'd100, external: 1'b0};
    tbm_init();
    tbw_init();
    if (!$value$plusargs("test=%s", test_name)) test_name = "train";
    if ($test$plusargs("phy_error_ppm=")) allow_bad_flits = 1'b1;
    $display("test %s", test_name);
    case (test_name)
      "train": test_train(0);
      "repair1": test_train(1);
      "repair2": test_train(2);
      "stream": test_stream();
      "goodput": test_goodput();
      "goodput_one": test_goodput_one();
      "bit_errors": test_bit_errors();
      "axi": test_axi();
      "axi_rate": test_axi_rate();
      "credit_pair": test_credit_pair();
      "pause": test_pause();
      "short": test_short();
      "idle_stuck": test_idle_stuck();
      "reset_first": test_reset_first();
      "reset_die": test_reset_die();
      "loss_traffic": test_loss_traffic();
      "upset": test_upset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
