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
    output logic                      [1:0]                         shared_ready,
    input  logic                      [1:0]                         irq,
    input  logic                      [1:0][                   3:0] link_state,
    input  logic                      [1:0]                         copies_agree,
    input  int                                                      reset_checked[2],
    input  logic                      [1:0][                   7:0] first_offers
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
  int planned = 0;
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
                           input int max_length_log, input int max_delay, input int id_range = 7);
    for (int d = 0; d < 2; d++) begin
      manager_cfg[d].transactions = manager_cfg[d].transactions + 32'(transactions);
      manager_cfg[d].id_range = 6'(id_range);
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
  // The payload registers start from random contents and have no reset, so any decoder event before
  // traffic would be one that its valid flag failed to mask.
  task automatic check_no_ecc_events();
    for (int d = 0; d < 2; d++) begin
      expect_reg(d, RegErrStatus,
                 (32'd1 << tb_pkg::ErrUncorrectable) | (32'd1 << tb_pkg::ErrCorrected), '0,
                 "ERR_STATUS decoder bits after training");
      expect_reg(d, RegCount + 4 * tb_pkg::CountUncorrectable, '1, '0,
                 "uncorrectable count after training");
      expect_reg(d, RegCount + 4 * tb_pkg::CountReplayCorrect, '1, '0,
                 "replay correction count after training");
      expect_reg(d, RegCount + 4 * tb_pkg::CountBufferCorrect, '1, '0,
                 "payload correction count after training");
    end
  endtask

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
    check_no_ecc_events();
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
  `include "tb_test_ecc.svh"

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

  // fault injection
  localparam longint CutSlack = 125;  // 8 cycles in ns around the interrupt that marks a cut

  bit watch_cuts = 1'b0;
  bit watch_failed = 1'b0;
  int cuts[2] = '{0, 0};
  logic [1:0] irq_last = '0;
  logic [1:0] failed_seen = '0;
  int failed_run[2] = '{0, 0};
  int held_checks[2] = '{0, 0};
  longint held_beats[2];

  typedef struct {
    int die;
    int seq;
    int bank;
    int row;
    int bits;
    longint flits;
    bit replayed;
    bit live;
  } ram_upset_t;

  ram_upset_t ram_upsets[$];

  // a rising interrupt, with only the session-lost bit enabled, marks a cut on that die
  always @(posedge clk_a) watch_irq(0);
  always @(posedge clk_b) watch_irq(1);

  function automatic void watch_irq(input int die);
    if (watch_cuts && irq[die] === 1'b1 && irq_last[die] !== 1'b1) begin
      cuts[die]++;
      tbm_cut(die, longint'($time), CutSlack);
      tbw_cut(die);
      $display("die %0d: session cut seen at cycle %0d", die, cycle);
    end
    irq_last[die] = irq[die];
  endfunction

  // a failed link answers new requests with SLVERR and holds off every stream input
  always @(posedge clk_a) watch_fail(0);
  always @(posedge clk_b) watch_fail(1);

  function automatic void watch_fail(input int die);
    logic   failed;
    longint beats;
    failed = watch_failed && link_state[die] == StateFailed;
    if (failed != failed_seen[die]) begin
      tbm_axi_failed(die, int'(failed), longint'($time));
      $display("die %0d: link %s the failed state at cycle %0d", die, failed ? "enters" : "leaves",
               cycle);
    end
    failed_seen[die] = failed;
    failed_run[die] = failed ? failed_run[die] + 1 : 0;
    beats = 0;
    for (int c = 0; c < Streams; c++) beats += longint'(source_stat[die][c].beats);
    // tready may follow the state one or two cycles late
    if (failed_run[die] > 3) begin
      held_checks[die]++;
      if (beats != held_beats[die]) begin
        failures++;
        $display("Error: die %0d: a stream input took a beat while the link was failed (cycle %0d)",
                 die, cycle);
      end
    end
    held_beats[die] = beats;
  endfunction

  // the injector makes a posted upset on the die's next falling edge
  task automatic expect_applied(input int die, input int prior);
    tick(die, 3);
    checks++;
    if (u_upset.applied[die] == prior) fail($sformatf("die %0d: upset not applied", die));
  endtask

  task automatic upset_window(input int die, input int copy, input int bit_index);
    int prior;
    prior = u_upset.applied[die];
    u_upset.post_hit(die, UnitRetryTx, 0, copy, bit_index);
    expect_applied(die, prior);
  endtask

  function automatic logic [71:0] random_mask(input int bits);
    logic [71:0] mask;
    mask = '0;
    while ($countones(mask) < bits) mask[rng.draw()%72] = 1'b1;
    return mask;
  endfunction

  function automatic bit word_taken(input int die, input int bank, input int row);
    foreach (ram_upsets[i])
    if (ram_upsets[i].die == die && ram_upsets[i].bank == bank && ram_upsets[i].row == row)
      return 1'b1;
    return 1'b0;
  endfunction

  // qword k of the flit in slot s lives in bank (k mod 4 + s) mod 4 at row 4s + k/4
  task automatic ram_upset(input int die, input int seq, input int qword, input int bits,
                           input bit replayed = 1'b0, input bit live = 1'b0);
    ram_upset_t record;
    int prior;
    record.die = die;
    record.seq = seq & 255;
    record.bank = (qword % 4 + seq % ReplaySlots) % ReplayBanks;
    record.row = 4 * (seq % ReplaySlots) + qword / 4;
    record.bits = bits;
    record.flits = tbw_tx_stat(die, TxFlits);
    record.replayed = replayed;
    record.live = live;
    prior = u_upset.applied[die];
    u_upset.post_flip(die, WordReplay, record.bank, record.row, WordWidthMax'(random_mask(bits)));
    expect_applied(die, prior);
    ram_upsets.push_back(record);
    $display(
        "die %0d: %0d-bit upset in qword %0d of the flit with sequence %0d (bank %0d row %0d) at cycle %0d",
        die, bits, qword, record.seq, record.bank, record.row, cycle);
  endtask

  // upset words hit that no later flit overwrote, per die and number of flipped bits
  function automatic int upsets_kept(input int die, input int bits, input bit with_replayed,
                                     input bit live_only = 1'b0);
    int kept;
    kept = 0;
    foreach (ram_upsets[i])
    if (ram_upsets[i].die == die && ram_upsets[i].bits == bits &&
          (with_replayed || !ram_upsets[i].replayed) && (!live_only || ram_upsets[i].live) &&
          tbw_tx_slot(
            die, ram_upsets[i].seq
        ) <= ram_upsets[i].flits)
      kept++;
    return kept;
  endfunction

  task automatic read_count(input int die, input int index, output logic [31:0] value);
    reg_read(die, RegCount + 12'(4 * index), value);
  endtask

  task automatic enable_loss_irq(input int die);
    reg_write(die, RegErrStatus, '1);
    reg_write(die, RegIntEnable, 32'h1);
  endtask

  // every channel busy with random packets, random backpressure, and many IDs outstanding on MS
  task automatic start_background();
    set_sinks(70);
    start_streams(channel_mask_all(), 1000000, 64, 4096, 80);
    if (HasAxi) start_axi(1000000, 80, 1'b0, 8, 16, 63);
  endtask

  task automatic drain_background(input int limit);
    stop_streams();
    if (HasAxi) stop_axi();
    wait_drained(limit);
  endtask

  task automatic fault_start();
    allow_bad_flits = 1'b1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    for (int d = 0; d < 2; d++) enable_loss_irq(d);
    watch_cuts = 1'b1;
    start_background();
    tick(0, 2000);
  endtask

  task automatic expect_no_loss();
    logic [31:0] status;
    for (int d = 0; d < 2; d++) begin
      reg_read(d, RegErrStatus, status);
      checks++;
      if (status[ErrSessionLost] || cuts[d] != 0)
        fail($sformatf("die %0d: session lost (%0d cuts seen)", d, cuts[d]));
    end
  endtask

  // corrupts the first transmission of the DATA flit with this sequence number
  task automatic corrupt_new(input int dir, input int seq, output bit done);
    longint prior;
    int waited;
    prior = tbw_tx_stat(dir, TxCorrupted);
    tbw_target(dir, TargetNew, seq & 255, 0);
    waited = 0;
    while (tbw_tx_stat(
        dir, TxCorrupted
    ) == prior && waited < 20000) begin
      tick(dir);
      waited++;
    end
    done = tbw_tx_stat(dir, TxCorrupted) != prior;
    checks++;
    if (!done) begin
      tbw_target(dir, 0, 0, 0);
      fail($sformatf("direction %0d: no flit with sequence %0d was sent", dir, seq & 255));
    end
  endtask

  // waits for a NAK of the receiving die as it reaches the sending die
  task automatic wait_nak(input int dir, input longint prior, input int limit, output int ack);
    int waited;
    waited = 0;
    while (tbw_stat(
        1 - dir, WireNak
    ) == prior && waited < limit) begin
      tick(dir);
      waited++;
    end
    ack = tbw_stat(1 - dir, WireNak) == prior ? -1 : int'(tbw_stat(1 - dir, WireNakAck));
  endtask

  function automatic int next_seq(input int dir, input int ahead);
    return int'((tbw_tx_stat(dir, TxNewest) + ahead) & 255);
  endfunction

  // a flit corrupted on the wire, and an upset of one of its words once the NAK reaches the sender, so the
  // replay that follows reads the word
  task automatic replayed_upset(input int dir, input int bits, output bit ok);
    int seq;
    int ack;
    bit done;
    longint naks;
    ok   = 1'b0;
    seq  = next_seq(dir, 3);
    naks = tbw_stat(1 - dir, WireNak);
    corrupt_new(dir, seq, done);
    if (!done) return;
    wait_nak(dir, naks, 2000, ack);
    checks++;
    if (ack != (seq + 255) % 256) begin
      fail($sformatf("direction %0d: NAK of %0d after flit %0d was corrupted", dir, ack, seq));
      return;
    end
    ram_upset(dir, seq, int'(rng.draw() % SlotQwords), bits, 1'b1);
    ok = 1'b1;
  endtask

  // a cut seen on both dies: sticky loss bit, interrupt, counters, then a new session
  task automatic expect_loss(input int prior[2], input longint sessions[2],
                             input logic [31:0] lost[2], output logic [31:0] status[2]);
    int waited;
    waited = 0;
    while ((cuts[0] == prior[0] || cuts[1] == prior[1]) && waited < 20000) begin
      tick(0);
      waited++;
    end
    for (int d = 0; d < 2; d++) begin
      logic [31:0] count;
      int total;
      checks++;
      if (cuts[d] == prior[d]) fail($sformatf("die %0d: no interrupt for the loss", d));
      checks++;
      if (irq[d] !== 1'b1) fail($sformatf("die %0d: interrupt not held after the loss", d));
      reg_read(d, RegErrStatus, status[d]);
      checks++;
      if (!status[d][ErrSessionLost]) fail($sformatf("die %0d: session-lost bit not set", d));
      total = 0;
      for (int c = 0; c < 4; c++) begin
        read_count(d, CountLoss0 + c, count);
        total += int'(count);
      end
      $display("die %0d: loss counters add up to %0d, %0d before", d, total, lost[d]);
      checks++;
      if (total <= int'(lost[d])) fail($sformatf("die %0d: no loss counter counted the cut", d));
    end
    wait_both_active(40000);
    expect_new_sessions(sessions);
    for (int d = 0; d < 2; d++) begin
      expect_reg(d, RegStatus, 32'h1F, {27'd0, 1'b1, StateActive}, "STATUS");
      reg_write(d, RegErrStatus, '1);
    end
  endtask

  // the first DATA flit after the cut in each direction starts a new session at sequence 0
  task automatic expect_new_sessions(input longint sessions[2]);
    int waited;
    waited = 0;
    while ((tbw_tx_stat(
        0, TxSessions
    ) == sessions[0] || tbw_tx_stat(
        1, TxSessions
    ) == sessions[1]) && waited < 8000) begin
      tick(0);
      waited++;
    end
    for (int dir = 0; dir < 2; dir++) begin
      checks++;
      if (tbw_tx_stat(dir, TxSessions) == sessions[dir] || tbw_tx_stat(dir, TxFirstSeq) != 0)
        fail($sformatf("direction %0d: no new session starting at sequence 0 after the cut", dir));
    end
  endtask

  task automatic loss_snapshot(output int prior[2], output longint sessions[2],
                               output logic [31:0] lost[2]);
    for (int d = 0; d < 2; d++) begin
      logic [31:0] count;
      prior[d] = cuts[d];
      sessions[d] = tbw_tx_stat(d, TxSessions);
      lost[d] = 0;
      for (int c = 0; c < 4; c++) begin
        read_count(d, CountLoss0 + c, count);
        lost[d] += count;
      end
    end
  endtask

  // the model must have enforced the predicted errors
  task automatic expect_predicted_errors();
    longint aborted;
    aborted = 0;
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < Streams; c++) aborted += tbm_stream_count(d, c, 3);
    $display("stream packets ended with TUSER: %0d", aborted);
    checks++;
    if (aborted == 0) fail("no stream packet was cut with TUSER");
    if (HasAxi)
      for (int d = 0; d < 2; d++) begin
        $display(
            "die %0d: %0d transactions outstanding at a cut, %0d completed with SLVERR by a cut",
            d, tbm_mm_count(d, 5), tbm_mm_count(d, 4));
        checks++;
        if (tbm_mm_count(d, 5) == 0 || tbm_mm_count(d, 4) == 0)
          fail($sformatf("die %0d: no transaction was outstanding at the cut", d));
      end
  endtask

  // replay ram upsets that must all be corrected: live and idle slots, the word being replayed, double
  // upsets in acknowledged and idle slots
  task automatic test_replay_upset();
    logic [31:0] scrub[2], replayed[2], uncorrectable[2], value;
    int inflight[2];
    int poisoned[2];
    int waited;
    planned = 80;
    fault_start();
    for (int d = 0; d < 2; d++) begin
      read_count(d, CountScrubCorrect, scrub[d]);
      read_count(d, CountReplayCorrect, replayed[d]);
      read_count(d, CountUncorrectable, uncorrectable[d]);
      inflight[d] = 0;
    end

    // single upsets in live and acknowledged slots under traffic
    for (int n = 0; n < 16; n++) begin
      int die, newest, acked, live, seq, qword;
      die = n % 2;
      tick(die, 40 + int'(rng.draw() % 200));
      newest = int'(tbw_tx_stat(die, TxNewest));
      acked  = int'(tbw_stat(1 - die, WireLastAck));
      live   = (newest - acked) & 255;
      if (live > ReplaySlots - 3) live = 0;
      if (n / 2 % 2 == 0 && live > 0) seq = acked + 1 + int'(rng.draw() % live);
      else seq = acked - 1 - int'(rng.draw() % (ReplaySlots - live - 2));
      seq   = seq & 255;
      qword = int'(rng.draw() % SlotQwords);
      if (!word_taken(
              die,
              (qword % 4 + seq % ReplaySlots) % ReplayBanks,
              4 * (seq % ReplaySlots) + qword / 4
          ))
        ram_upset(die, seq, qword, 1, 1'b0, n / 2 % 2 == 0 && live > 0);
    end

    // single upsets in the word being replayed
    for (int n = 0; n < 6; n++) begin
      bit ok;
      replayed_upset(n % 2, 1, ok);
      if (ok) inflight[n%2]++;
      tick(0, 400);
    end
    for (int d = 0; d < 2; d++) begin
      read_count(d, CountReplayCorrect, value);
      $display("die %0d: %0d replayed words corrected for %0d upsets in replayed words", d,
               value - replayed[d], inflight[d]);
      checks++;
      if (inflight[d] == 0 || int'(value - replayed[d]) < inflight[d])
        fail($sformatf(
             "die %0d: %0d replayed words corrected, %0d upset", d, value - replayed[d], inflight[d]
             ));
    end

    // double upsets in acknowledged slots under traffic
    for (int d = 0; d < 2; d++) begin
      int seq, qword;
      seq   = int'((tbw_stat(1 - d, WireLastAck) - 3) & 255);
      qword = int'(rng.draw() % SlotQwords);
      ram_upset(d, seq, qword, 2);
      tick(0, 300);
    end

    // live slots while the traffic winds down, so the last ones are not written again
    stop_streams();
    if (HasAxi) stop_axi();
    for (int n = 0; n < 400; n++) begin
      int die, newest, acked, live, seq, qword;
      die = n % 2;
      tick(die, 4);
      newest = int'(tbw_tx_stat(die, TxNewest));
      acked  = int'(tbw_stat(1 - die, WireLastAck));
      live   = (newest - acked) & 255;
      if (live == 0 || live >= ReplaySlots) continue;
      seq   = (acked + 1 + int'(rng.draw() % live)) & 255;
      qword = int'(rng.draw() % SlotQwords);
      if (!word_taken(
              die,
              (qword % 4 + seq % ReplaySlots) % ReplayBanks,
              4 * (seq % ReplaySlots) + qword / 4
          ))
        ram_upset(die, seq, qword, 1, 1'b0, 1'b1);
      if (streams_drained() && managers_drained()) break;
      tick(die, 12);
    end
    wait_drained(150000);
    tick(0, 500);
    for (int d = 0; d < 2; d++) begin
      $display("die %0d: %0d single upsets of live slots kept until the slots were idle", d,
               upsets_kept(d, 1, 1'b0, 1'b1));
      checks++;
      if (upsets_kept(d, 1, 1'b0, 1'b1) == 0)
        fail($sformatf("die %0d: no upset of a live slot lasted until the slot was idle", d));
    end

    // single and double upsets in idle slots
    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 4; n++) begin
        int seq, qword;
        do begin
          seq   = int'(rng.draw() % 256);
          qword = int'(rng.draw() % SlotQwords);
        end while (word_taken(
            d, (qword % 4 + seq % ReplaySlots) % ReplayBanks, 4 * (seq % ReplaySlots) + qword / 4
        ));
        ram_upset(d, seq, qword, n == 3 ? 2 : 1);
        if (n == 3) poisoned[d] = seq % ReplaySlots;
      end
    end

    // the scrubber visits every word within 8,192 cycles
    waited = 0;
    forever begin
      bit done;
      done = 1'b1;
      for (int d = 0; d < 2; d++) begin
        logic [31:0] scrubbed, bad;
        read_count(d, CountScrubCorrect, scrubbed);
        read_count(d, CountUncorrectable, bad);
        if (int'(scrubbed - scrub[d]) < upsets_kept(
                d, 1, 1'b0
            ) || int'(bad - uncorrectable[d]) < upsets_kept(
                d, 2, 1'b1
            ))
          done = 1'b0;
      end
      if (done || waited > 8192 + 256) break;
      tick(0, 100);
      waited += 112;
    end
    for (int d = 0; d < 2; d++) begin
      logic [31:0] scrubbed, bad, status;
      read_count(d, CountScrubCorrect, scrubbed);
      read_count(d, CountUncorrectable, bad);
      $display(
          "die %0d: scrubber corrected %0d words for %0d single upsets kept, %0d uncorrectable for %0d double, within %0d cycles",
          d, scrubbed - scrub[d], upsets_kept(d, 1, 1'b0), bad - uncorrectable[d], upsets_kept(
          d, 2, 1'b1), waited);
      checks++;
      if (int'(scrubbed - scrub[d]) < upsets_kept(d, 1, 1'b0))
        fail($sformatf(
             "die %0d: scrubber corrected %0d words, %0d upsets were kept",
             d,
             scrubbed - scrub[d],
             upsets_kept(
                 d, 1, 1'b0
             )
             ));
      checks++;
      if (int'(bad - uncorrectable[d]) < upsets_kept(d, 2, 1'b1))
        fail($sformatf(
             "die %0d: %0d uncorrectable words counted, %0d double upsets were kept",
             d,
             bad - uncorrectable[d],
             upsets_kept(
                 d, 2, 1'b1
             )
             ));
      reg_read(d, RegErrStatus, status);
      checks++;
      if (!status[ErrCorrected]) fail($sformatf("die %0d: corrected-word bit not set", d));
    end
    expect_no_loss();

    // the slot of an idle double upset, written again, replays without a loss
    start_background();
    tick(0, 1000);
    for (int d = 0; d < 2; d++) begin
      int seq, ack;
      bit done;
      longint naks, replays;
      seq = next_seq(d, 1);
      seq = (seq + ((poisoned[d] - seq) & 31)) & 255;
      if (((seq - next_seq(d, 0)) & 255) < 3) seq = (seq + ReplaySlots) & 255;
      naks = tbw_stat(1 - d, WireNak);
      replays = tbw_tx_stat(d, TxReplays);
      corrupt_new(d, seq, done);
      wait_nak(d, naks, 2000, ack);
      tick(d, 200);
      checks++;
      if (tbw_tx_stat(d, TxReplays) == replays)
        fail($sformatf("direction %0d: no replay of the rewritten slot %0d", d, poisoned[d]));
      else $display("direction %0d: slot %0d replayed from sequence %0d", d, poisoned[d], seq);
    end
    tick(0, 2000);
    drain_background(150000);
    expect_no_loss();
  endtask

  // a double upset in the word being replayed is a loss that both dies signal
  task automatic test_replay_double();
    planned = 58;
    fault_start();
    for (int n = 0; n < 2; n++) begin
      int prior[2];
      longint sessions[2], inverted;
      logic [31:0] lost[2], status[2], bad, bad_now;
      bit ok;
      loss_snapshot(prior, sessions, lost);
      inverted = tbw_tx_stat(n, TxInverted);
      read_count(n, CountUncorrectable, bad);
      replayed_upset(n, 2, ok);
      expect_loss(prior, sessions, lost, status);
      checks++;
      if (tbw_tx_stat(n, TxInverted) == inverted)
        fail($sformatf("die %0d: the uncorrectable flit was not sent with its CRC inverted", n));
      read_count(n, CountUncorrectable, bad_now);
      checks++;
      if (bad_now == bad || !status[n][ErrUncorrectable])
        fail($sformatf("die %0d: uncorrectable word not counted", n));
      tick(0, 4000);
    end
    drain_background(150000);
    expect_predicted_errors();
  endtask

  // one copy of the link state machine upset in every state of a training and a retrain, and one copy of
  // the retry window under traffic
  int tmr_hits[2][2] [16];
  int tmr_copy[2][3];

  task automatic tmr_phase(input int phase, input int limit, output int took);
    int cooldown[2];
    int active_run;
    bit left;
    took = -1;
    left = phase == 0;
    active_run = 0;
    cooldown = '{0, 0};
    for (int t = 0; t < limit; t++) begin
      tick(0);
      for (int d = 0; d < 2; d++) begin
        int state;
        state = int'(link_state[d]);
        if (cooldown[d] > 0) begin
          cooldown[d]--;
        end else if (copies_agree[d] && (tmr_hits[phase][d][state] < 3 || rng.chance(1))) begin
          int copy;
          copy = int'(rng.draw() % 3);
          u_upset.post_hit(d, UnitLinkFsm, 0, copy, int'(rng.draw() % 128));
          tmr_hits[phase][d][state]++;
          tmr_copy[d][copy]++;
          cooldown[d] = 16 + int'(rng.draw() % 48);
        end
      end
      if (link_state[0] != StateActive || link_state[1] != StateActive) begin
        left = 1'b1;
        active_run = 0;
      end else if (left) begin
        if (active_run == 0) took = t;
        active_run++;
        if (active_run > 400) break;
      end
    end
  endtask

  task automatic test_tmr();
    int took[2];
    int window_upsets[2];
    bit upset_counter;
    logic [31:0] value, status;
    upset_counter = $test$plusargs("upset_counter");
    planned = 80;
    allow_bad_flits = 1'b1;
    window_upsets = '{0, 0};

    // training from reset, once the internal resets of both dies have ended
    release_resets();
    tick(0, 8);
    tmr_phase(0, 40000, took[0]);
    check_identity();
    for (int d = 0; d < 2; d++) enable_loss_irq(d);
    watch_cuts = 1'b1;
    start_background();
    tick(0, 1000);

    // retry window copies under traffic with replays
    error_ppm = {32'd500, 32'd500};
    for (int n = 0; n < 40; n++) begin
      tick(0, 50 + int'(rng.draw() % 100));
      upset_window(n % 2, int'(rng.draw() % 3), int'(rng.draw() % 128));
      window_upsets[n%2]++;
    end
    error_ppm = '0;
    tick(0, 1000);

    // a retrain under traffic
    reg_write(int'(rng.draw() % 2), RegCtrl, 32'h7);
    tmr_phase(1, 40000, took[1]);
    tick(0, 2000);
    drain_background(150000);

    $display("training with upsets took %0d cycles, the retrain %0d", took[0], took[1]);
    for (int phase = 0; phase < 2; phase++) begin
      checks++;
      if (took[phase] < 0 || took[phase] > TrainLimit)
        fail($sformatf(
             "%s took %0d cycles with upsets, the limit of one attempt is %0d",
             phase == 0 ? "training" : "the retrain",
             took[phase],
             TrainLimit
             ));
      for (int state = StateHello; state <= StateActive; state++) begin
        checks++;
        if (tmr_hits[phase][0][state] + tmr_hits[phase][1][state] == 0)
          fail($sformatf(
               "no upset in state %0d of the %s", state, phase == 0 ? "training" : "retrain"));
      end
    end
    for (int d = 0; d < 2; d++) begin
      $display(
          "die %0d: upsets per state in training %p, in the retrain %p, per copy %p, window %0d",
          d, tmr_hits[0][d], tmr_hits[1][d], tmr_copy[d], window_upsets[d]);
      for (int copy = 0; copy < 3; copy++) begin
        read_count(d, CountTmrMismatch0 + copy, value);
        $display("die %0d: copy %0d differed from the vote in %0d cycles", d, copy, value);
        checks++;
        if (tmr_copy[d][copy] == 0 ? value != 0 : int'(value) < tmr_copy[d][copy])
          fail($sformatf(
               "die %0d: mismatch counter of copy %0d reads %0d after %0d upsets",
               d,
               copy,
               value,
               tmr_copy[d][copy]
               ));
      end
      read_count(d, CountAttempts, value);
      checks++;
      if (value != 2)
        fail($sformatf("die %0d: %0d training attempts for one training and one retrain", d, value
             ));
      read_count(d, CountRetrains, value);
      checks++;
      if (value != 1) fail($sformatf("die %0d: %0d retrains counted for one", d, value));
      reg_read(d, RegErrStatus, status);
      checks++;
      if (!status[ErrTmr]) fail($sformatf("die %0d: TMR mismatch bit not set", d));
      if (upset_counter) begin
        read_count(d, CountUpset, value);
        $display("die %0d: voted register mismatches %0d for %0d window upsets", d, value,
                 window_upsets[d]);
        checks++;
        if (int'(value) < window_upsets[d] || !status[ErrUpset])
          fail($sformatf(
               "die %0d: %0d voted register mismatches counted for %0d window upsets",
               d,
               value,
               window_upsets[d]
               ));
      end
    end
    expect_no_loss();
  endtask

  // NAKs of sequence 255 and 0, and a NAK that arrives in the middle of a replay after a lost NAK
  task automatic wait_newest(input int dir, input int low, input int high);
    int waited;
    waited = 0;
    while (!(tbw_tx_stat(
        dir, TxNewest
    ) >= low && tbw_tx_stat(
        dir, TxNewest
    ) <= high) && waited < 40000) begin
      tick(dir, 4);
      waited += 4;
    end
  endtask

  int seq_targets[2] = '{255, 0};

  task automatic test_nak_wrap();
    planned = 33;
    fault_start();
    for (int dir = 0; dir < 2; dir++) begin
      int seq, ack;
      bit done;
      longint naks, replays, restarts, corrupted;
      foreach (seq_targets[i]) begin
        wait_newest(dir, 150, 250);
        naks = tbw_stat(1 - dir, WireNak);
        replays = tbw_tx_stat(dir, TxReplays);
        corrupt_new(dir, seq_targets[i], done);
        wait_nak(dir, naks, 2000, ack);
        tick(dir, 100);
        $display("direction %0d: flit %0d corrupted, NAK of %0d, replay from %0d", dir,
                 seq_targets[i], ack, tbw_tx_stat(dir, TxReplayStart));
        checks++;
        if (ack != (seq_targets[i] + 255) % 256 || tbw_tx_stat(
                dir, TxReplays
            ) == replays || tbw_tx_stat(
                dir, TxReplayStart
            ) != seq_targets[i])
          fail($sformatf("direction %0d: no replay from %0d after its NAK", dir, seq_targets[i]));
      end

      // the first NAK is lost, the long replay that follows gets a second corrupted flit
      restarts  = tbw_tx_stat(dir, TxRestarts);
      corrupted = tbw_tx_stat(1 - dir, TxCorrupted);
      tbw_target(1 - dir, TargetNak, 0, 0);
      seq = next_seq(dir, 3);
      corrupt_new(dir, seq, done);
      tbw_target(dir, TargetReplayed, 0, 1);
      naks = tbw_tx_stat(dir, TxCorrupted);
      for (int t = 0; t < 3000 && tbw_tx_stat(dir, TxRestarts) == restarts; t++) tick(dir);
      $display("direction %0d: NAK lost %0d, replays restarted %0d, corrupted %0d", dir,
               tbw_tx_stat(1 - dir, TxCorrupted) - corrupted, tbw_tx_stat(dir, TxRestarts
               ) - restarts, tbw_tx_stat(dir, TxCorrupted) - naks);
      checks++;
      if (tbw_tx_stat(1 - dir, TxCorrupted) == corrupted) fail("the NAK was not corrupted");
      checks++;
      if (tbw_tx_stat(dir, TxRestarts) == restarts)
        fail($sformatf("direction %0d: no NAK arrived during a replay", dir));
      tbw_target(dir, 0, 0, 0);
      tbw_target(1 - dir, 0, 0, 0);
      tick(0, 1000);
    end
    drain_background(150000);
    expect_no_loss();
  endtask

  // lanes
  function automatic int used_lane(input logic [17:0] mask, input int index);
    int seen;
    seen = 0;
    for (int p = 0; p < PhyLanes; p++)
    if (mask[p]) begin
      if (seen == index) return p;
      seen++;
    end
    return 0;
  endfunction

  // cycles until both dies are active with the broken lanes out of both masks of each direction
  task automatic wait_repaired(input logic [1:0][17:0] broken, input longint start, input int limit,
                               output int waited);
    forever begin
      if (link_state[0] == StateActive && link_state[1] == StateActive) begin
        logic [31:0] rx, tx;
        bit ok;
        ok = 1'b1;
        for (int dir = 0; dir < 2; dir++) begin
          reg_read(1 - dir, RegRxLanes, rx);
          reg_read(dir, RegTxLanes, tx);
          if ((rx[17:0] & broken[dir]) != 0 || (tx[17:0] & broken[dir]) != 0 || $countones(
                  rx[17:0]
              ) < LogicalLanes)
            ok = 1'b0;
        end
        if (ok && link_state[0] == StateActive && link_state[1] == StateActive) break;
      end
      tick(0, 4);
      if (cycle - start > limit) break;
    end
    waited = int'(cycle - start);
    if (waited > limit) waited = -1;
  endtask

  task automatic wait_link_state(input int die, input logic [3:0] state, input int limit,
                                 output bit seen);
    int waited;
    waited = 0;
    while (link_state[die] != state && waited < limit) begin
      tick(0);
      waited++;
    end
    seen = link_state[die] == state;
  endtask

  task automatic wait_left_active(input int limit, output int waited);
    waited = 0;
    while (link_state[0] == StateActive && link_state[1] == StateActive && waited < limit) begin
      tick(0);
      waited++;
    end
    if (waited >= limit) waited = -1;
  endtask

  task automatic retrain_full_lanes();
    int waited;
    stuck_zero = '0;
    stuck_one  = '0;
    reg_write(0, RegCtrl, 32'h7);
    wait_left_active(4000, waited);
    wait_both_active(40000);
    check_lanes('0);
  endtask

  task automatic stick_used_lane(input int dir, inout logic [1:0][17:0] broken, output int lane);
    logic [31:0] tx;
    do begin
      reg_read(dir, RegTxLanes, tx);
      lane = used_lane(tx[17:0], int'(rng.draw() % LogicalLanes));
    end while (broken[dir][lane]);
    broken[dir][lane] = 1'b1;
    if (rng.chance(50)) stuck_zero[dir][lane] = 1'b1;
    else stuck_one[dir][lane] = 1'b1;
    $display("direction %0d: lane %0d stuck at cycle %0d", dir, lane, cycle);
  endtask

  // a lane stuck while a retrain runs, in each step, and while the link trains after a loss
  task automatic test_watchdog_retrain();
    logic [3:0] steps[6] = '{
        StateHello,
        StateLaneTest,
        StateLaneReport,
        StateDeskew,
        StateLinkUp,
        StateActive
    };
    int cases;
    // one bit per case: the six steps, a retrain while the watchdog counts, a loss
    cases = 'hFF;
    void'($value$plusargs("cases=%h", cases));
    planned = 10 * $countones(cases);
    fault_start();
    for (int n = 0; n < 7; n++) begin
      int dir, lane, waited;
      longint start;
      logic [1:0][17:0] broken;
      bit seen;
      if (!cases[n]) continue;
      dir = n % 2;
      broken = '0;
      if (n < 6) begin
        reg_write(int'(rng.draw() % 2), RegCtrl, 32'h7);
        if (steps[n] == StateActive) begin
          wait_left_active(4000, waited);
          wait_link_state(1 - dir, StateActive, 20000, seen);
        end else begin
          wait_link_state(1 - dir, steps[n], 20000, seen);
        end
        checks++;
        if (!seen)
          fail($sformatf("die %0d never reached state %0d in the retrain", 1 - dir, steps[n]));
        tick(0, int'(rng.draw() % 24));
        stick_used_lane(dir, broken, lane);
        start = cycle;
        $display("lane stuck in state %0d of a retrain", steps[n]);
      end else begin
        // the watchdog is counting when the retrain is requested
        stick_used_lane(dir, broken, lane);
        start = cycle;
        tick(0, 300 + int'(rng.draw() % 400));
        reg_write(int'(rng.draw() % 2), RegCtrl, 32'h7);
        $display("retrain requested %0d cycles after the lane stuck", cycle - start);
      end
      wait_repaired(broken, start, 20000, waited);
      $display("active and repaired %0d cycles after the lane stuck", waited);
      checks++;
      if (waited < 0) fail("link not active and repaired within 20000 cycles of the fault");
      retrain_full_lanes();
    end
    expect_no_loss();

    // a lane stuck while the link trains after a loss, here the reset of one die
    if (cases[7]) begin
      int prior[2], waited, lane, die;
      longint sessions[2], start;
      logic [31:0] lost[2], status;
      logic [1:0][17:0] broken;
      bit seen;
      die = int'(rng.draw() % 2);
      broken = '0;
      loss_snapshot(prior, sessions, lost);
      reset_one_die(die);
      wait_link_state(1 - die, StateLaneTest, 20000, seen);
      checks++;
      if (!seen) fail("no training after the loss");
      tick(0, int'(rng.draw() % 200));
      stick_used_lane(int'(rng.draw() % 2), broken, lane);
      start = cycle;
      wait_repaired(broken, start, 20000, waited);
      $display("after the loss: active and repaired %0d cycles after the lane stuck", waited);
      checks++;
      if (waited < 0) fail("link not active and repaired within 20000 cycles of the fault");
      reg_read(1 - die, RegErrStatus, status);
      checks++;
      if (cuts[1-die] == prior[1-die] || !status[ErrSessionLost])
        fail($sformatf("die %0d did not see the reset of die %0d as a loss", 1 - die, die));
      expect_new_sessions(sessions);
    end
    tick(0, 3000);
    drain_background(150000);
  endtask

  // a second lane failing during the repair, then a third that leaves the link failed
  task automatic test_repair_second();
    int waited, lane;
    longint first, second, third;
    logic [1:0][17:0] broken;
    logic [31:0] status[2], value;
    logic [3:0] step;
    bit seen;
    int prior[2];
    longint sessions[2];
    logic [31:0] lost[2];
    planned = 39;
    fault_start();
    broken = '0;
    stick_used_lane(0, broken, lane);
    first = cycle;
    wait_left_active(4096, waited);
    $display("first lane detected after %0d cycles", waited);
    step = rng.chance(50) ? StateLaneTest : StateDeskew;
    void'($value$plusargs("second_step=%d", step));
    wait_link_state(1, step, 20000, seen);
    tick(0, int'(rng.draw() % 24));
    stick_used_lane(0, broken, lane);
    second = cycle;
    $display("second lane stuck in state %0d of the repair", step);
    wait_repaired(broken, second, 20000, waited);
    $display("active on both spares %0d cycles after the second fault, %0d after the first",
             waited, cycle - first);
    checks++;
    if (waited < 0) fail("link not active and repaired within 20000 cycles of the second fault");
    check_lanes(broken);
    expect_no_loss();
    tick(0, 3000);

    // a third lane: no training can succeed, the link fails and the session is cut
    loss_snapshot(prior, sessions, lost);
    watch_failed = 1'b1;
    stick_used_lane(0, broken, lane);
    third = cycle;
    fork
      wait_state(0, StateFailed, 150000, waited);
      wait_state(1, StateFailed, 150000, waited);
    join
    $display("link failed %0d cycles after the third lane stuck", cycle - third);
    for (int d = 0; d < 2; d++) begin
      checks++;
      if (link_state[d] != StateFailed) fail($sformatf("die %0d: link not failed", d));
      reg_read(d, RegErrStatus, status[d]);
      checks++;
      if (!status[d][ErrSessionLost] || !status[d][ErrLinkFailed] || cuts[d] == prior[d])
        fail($sformatf(
             "die %0d: ERR_STATUS 0x%03h, %0d cuts, after the link failed", d, status[d], cuts[d]));
    end
    if (HasAxi) for (int d = 0; d < 2; d++) manager_cfg[d].ready_percent = 7'd100;
    tick(0, 3000);
    for (int d = 0; d < 2; d++) begin
      $display("die %0d: stream inputs held off in %0d cycles checked", d, held_checks[d]);
      checks++;
      if (held_checks[d] < 2000)
        fail($sformatf("die %0d: stream hold-off checked in %0d cycles", d, held_checks[d]));
      // at once: the answer never waits for the link, whose shortest training step takes 1,280 cycles
      if (HasAxi) begin
        real read_latency, write_latency;
        read_latency  = real'(tbm_mm_count(d, 8)) / 15.625;
        write_latency = real'(tbm_mm_count(d, 9)) / 15.625;
        $display(
            "die %0d: %0d requests answered with SLVERR while failed, reads after at most %0.0f cycles, writes %0.0f after their last W beat",
            d, tbm_mm_count(d, 6), read_latency, write_latency);
        checks++;
        if (tbm_mm_count(d, 6) == 0 || read_latency > 256.0 || write_latency > 256.0)
          fail($sformatf(
               "die %0d: %0d requests answered while failed, after %0.0f and %0.0f cycles",
               d,
               tbm_mm_count(
                   d, 6
               ),
               read_latency,
               write_latency
               ));
        manager_cfg[d].ready_percent = 7'd80;
      end
    end

    // the lanes recover and a retrain starts a new session
    stuck_zero = '0;
    stuck_one  = '0;
    for (int d = 0; d < 2; d++) reg_write(d, RegErrStatus, '1);
    reg_write(0, RegCtrl, 32'h7);
    reg_write(1, RegCtrl, 32'h7);
    wait_both_active(40000);
    watch_failed = 1'b0;
    expect_new_sessions(sessions);
    tick(0, 3000);
    drain_background(150000);
    expect_predicted_errors();
  endtask

  // a reset of one die: no port takes a transfer in reset, every port is offered one in the first cycle
  task automatic reset_one_die(input int die);
    int checked, offset_ps;
    logic [31:0] id;
    checked   = reset_checked[die];

    // asserted at a random point of the cycle, released on a falling edge
    offset_ps = int'(rng.draw() % 15000);
    tick(die);
    #(offset_ps * 1ps);
    rst_n[die] = 1'b0;
    tbm_die_reset(die, longint'($time), CutSlack);
    tbw_cut(die);
    $display("die %0d reset at cycle %0d", die, cycle);
    tick(die, 20 + int'(rng.draw() % 40));
    fork
      begin
        if (die == 0) @(negedge clk_a);
        else @(negedge clk_b);
        rst_n[die] = 1'b1;
      end
      first_read(die, id);
    join
    $display("die %0d reset released at cycle %0d, %0d cycles checked in reset", die, cycle,
             reset_checked[die] - checked);
    checks++;
    if (id !== IdValue)
      fail($sformatf("die %0d: ID read in the first cycle returned 0x%08h", die, id));
    checks++;
    if (reset_checked[die] - checked < 20)
      fail($sformatf("die %0d: reset checked in %0d cycles", die, reset_checked[die] - checked));
    checks++;
    if (first_offers[die] != 8'hFF)
      fail($sformatf(
           "die %0d: transfers offered in the first cycle after reset %b", die, first_offers[die]));
    enable_loss_irq(die);
  endtask

  // one die reset in the middle of traffic on every port
  task automatic test_reset_traffic();
    int die, peer, prior[2], waited;
    longint sessions[2];
    logic [31:0] lost[2], status;
    die = 0;
    void'($value$plusargs("reset_die=%d", die));
    peer = 1 - die;
    planned = 26;
    fault_start();
    tick(0, int'(rng.draw() % 2000));
    loss_snapshot(prior, sessions, lost);
    reset_one_die(die);

    // the peer sees a loss, both train a new session
    waited = 0;
    while (cuts[peer] == prior[peer] && waited < 20000) begin
      tick(0);
      waited++;
    end
    reg_read(peer, RegErrStatus, status);
    checks++;
    if (cuts[peer] == prior[peer] || !status[ErrSessionLost])
      fail($sformatf("die %0d did not see the reset of die %0d as a loss", peer, die));
    wait_both_active(40000);
    expect_new_sessions(sessions);
    reg_write(peer, RegErrStatus, '1);
    tick(0, 5000);
    drain_background(150000);
    for (int c = 0; c < Streams; c++)
      $display(
          "stream %0d: die %0d abandoned %0d packets, %0d dropped in its reset",
          c,
          die,
          tbm_stream_count(
              die, c, 6
          ),
          tbm_stream_count(
              peer, c, 7
          )
      );
    if (HasAxi) begin
      $display("die %0d: %0d transactions dropped by the reset; die %0d: %0d cut", die,
               tbm_mm_count(die, 7), peer, tbm_mm_count(peer, 5));
      checks++;
      if (tbm_mm_count(peer, 5) == 0)
        fail($sformatf("die %0d: no transaction outstanding at the cut", peer));
    end
  endtask

  // stuck-lane detection and recovery, on an idle direction and under full traffic
  task automatic stuck_measure(input int dir, output int detect, output int recover);
    int lane;
    longint start;
    logic [1:0][17:0] broken;
    broken = '0;
    stick_used_lane(dir, broken, lane);
    start = cycle;
    wait_left_active(4096, detect);
    wait_repaired(broken, start, 20000, recover);
  endtask

  task automatic test_stuck_traffic();
    int detect[2], recover[2];
    planned = 31;
    allow_bad_flits = 1'b1;
    release_resets();
    check_identity();
    wait_both_active(40000);
    for (int d = 0; d < 2; d++) enable_loss_irq(d);
    watch_cuts = 1'b1;

    // only die 1 sends, so direction 0 carries IDLE flits
    set_sinks(70);
    for (int c = 0; c < Streams; c++) begin
      source_cfg[1][c].packets = 1000000;
      source_cfg[1][c].min_bytes = 13'd64;
      source_cfg[1][c].max_bytes = 13'd4096;
      source_cfg[1][c].valid_percent = 7'd80;
    end
    tick(0, 2000);
    stuck_measure(0, detect[0], recover[0]);
    retrain_full_lanes();

    // every channel of both directions busy
    start_background();
    tick(0, 2000);
    stuck_measure(1, detect[1], recover[1]);
    $display(
        "stuck lane on an idle direction: detected after %0d cycles, active and repaired after %0d",
        detect[0], recover[0]);
    $display(
        "stuck lane under full traffic: detected after %0d cycles, active and repaired after %0d",
        detect[1], recover[1]);
    for (int n = 0; n < 2; n++) begin
      checks++;
      if (detect[n] < 0 || detect[n] > 2048)
        fail($sformatf("stuck lane detected after %0d cycles, the target is 2048", detect[n]));
      checks++;
      if (recover[n] < 0 || recover[n] > 20000)
        fail($sformatf("link active and repaired after %0d cycles, the target is 20000", recover[n]
             ));
    end
    tick(0, 2000);
    drain_background(150000);
    expect_no_loss();
  endtask

  `include "tb_test_payload.svh"
  `include "tb_test_start.svh"
  `include "tb_test_stall.svh"
  `include "tb_test_tree.svh"
  `include "tb_test_train_fail.svh"
  `include "tb_test_replay.svh"
  `include "tb_test_ports.svh"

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
      if (unknown_controls(d) != planted_unknown[d])
        fail($sformatf("die %0d: control outputs unknown in %0d cycles", d, unknown_controls(d)));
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
    for (int dir = 0; dir < 2; dir++) begin
      tbw_tx_report(dir);
      checks++;
      if (tbw_tx_stat(
              dir, TxBad
          ) != tx_bad_allowed[dir] || tbw_tx_stat(
              dir, TxSeqErrors
          ) != tx_order_allowed[dir])
        fail($sformatf(
             "transmit side %0d: %0d flits with a bad CRC, %0d out of sequence",
             dir,
             tbw_tx_stat(
                 dir, TxBad
             ),
             tbw_tx_stat(
                 dir, TxSeqErrors
             )
             ));
    end
    if (checks == 0) fail("nothing was checked");
    if (checks < planned) fail($sformatf("%0d checks ran, %0d were planned", checks, planned));
    if (failures == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  endtask

  `include "tb_test_sideband.svh"
  `include "tb_test_session.svh"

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
    if ($test$plusargs("sb_show")) sb_show = 1'b1;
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
      "upset_sites": test_upset_sites();
      "replay_upset": test_replay_upset();
      "replay_double": test_replay_double();
      "tmr": test_tmr();
      "nak_wrap": test_nak_wrap();
      "watchdog_retrain": test_watchdog_retrain();
      "repair_second": test_repair_second();
      "reset_traffic": test_reset_traffic();
      "stuck_traffic": test_stuck_traffic();
      "ecc": test_ecc();
      "payload": test_payload();
      "payload_pair": test_payload_pair();
      "payload_sides": test_payload_sides();
      "start_state": test_start_state();
      "stall_losses": test_stall_losses();
      "reset_tree": test_reset_tree();
      "voted_sideband": test_voted_sideband();
      "sideband_cause": test_sideband_cause();
      "voted_pulse": test_voted_pulse();
      "train_fail": test_train_fail();
      "replay_banks": test_replay_banks();
      "session_link_up": test_session_link_up();
      "session_cut_crc": test_session_cut_crc();
      "session_report": test_session_report();
      "pause_head": test_pause_head();
      "slverr_waiting": test_failed_requests(6, 1500);
      "slverr_fair": test_failed_requests(0, 5000);
      "ack_in_replay": test_ack_in_replay();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
