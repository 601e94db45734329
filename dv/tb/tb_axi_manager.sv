`timescale 1ns / 1ps

module tb_axi_manager #(
    parameter int Die = 0
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  tb_pkg::axi_manager_cfg_t                          cfg,
    output tb_pkg::axi_manager_stat_t                         stat,
    output logic                      [  tb_pkg::IdWidth-1:0] awid,
    output logic                      [tb_pkg::AddrWidth-1:0] awaddr,
    output logic                      [                  7:0] awlen,
    output logic                      [                  2:0] awsize,
    output logic                      [                  1:0] awburst,
    output logic                                              awlock,
    output logic                      [                  3:0] awcache,
    output logic                      [                  2:0] awprot,
    output logic                      [                  3:0] awqos,
    output logic                      [                  3:0] awregion,
    output logic                                              awvalid,
    input  logic                                              awready,
    output logic                      [tb_pkg::BeatWidth-1:0] wdata,
    output logic                      [tb_pkg::BeatBytes-1:0] wstrb,
    output logic                                              wlast,
    output logic                                              wvalid,
    input  logic                                              wready,
    input  logic                      [  tb_pkg::IdWidth-1:0] bid,
    input  logic                      [                  1:0] bresp,
    input  logic                                              bvalid,
    output logic                                              bready,
    output logic                      [  tb_pkg::IdWidth-1:0] arid,
    output logic                      [tb_pkg::AddrWidth-1:0] araddr,
    output logic                      [                  7:0] arlen,
    output logic                      [                  2:0] arsize,
    output logic                      [                  1:0] arburst,
    output logic                                              arlock,
    output logic                      [                  3:0] arcache,
    output logic                      [                  2:0] arprot,
    output logic                      [                  3:0] arqos,
    output logic                      [                  3:0] arregion,
    output logic                                              arvalid,
    input  logic                                              arready,
    input  logic                      [  tb_pkg::IdWidth-1:0] rid,
    input  logic                      [tb_pkg::BeatWidth-1:0] rdata,
    input  logic                      [                  1:0] rresp,
    input  logic                                              rlast,
    input  logic                                              rvalid,
    output logic                                              rready
);
  import tb_pkg::*;

  random_source rng;
  random_source rng_aw;
  random_source rng_w;
  random_source rng_ar;
  random_source rng_resp;

  localparam int Outstanding = 32;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [15:0]          attr;
    logic [5:0]           holdoff;
  } request_t;

  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } wbeat_t;

  request_t aw_queue[$];
  request_t ar_queue[$];
  wbeat_t w_queue[$];
  int writes_open;
  int reads_open;
  int incr_sweep;
  int fixed_sweep;
  int wrap_sweep;
  int page_sweep;
  int holdoff_count;
  logic aw_offer, w_offer, ar_offer;
  int w_offered = 0;
  logic [31:0] issued = '0;
  logic [31:0] completed = '0;
  logic [31:0] failures = '0;
  logic [31:0] b_responses = '0;
  logic [7:0] most_reads = '0;
  logic [7:0] most_writes = '0;
  logic [31:0] w_leads = '0;
  logic [31:0] abandoned = '0;
  bit running = 1'b0;
  int resets = 0;
  int generator_resets = 0;
  int aw_resets = 0;
  int w_resets = 0;
  int ar_resets = 0;
  int port_resets = 0;

  assign stat = '{
          issued,
          completed + abandoned,
          failures,
          b_responses,
          most_reads,
          most_writes,
          w_leads
      };

  assign awvalid = aw_offer & rst_n;
  assign wvalid = w_offer & rst_n;
  assign arvalid = ar_offer & rst_n;

  initial begin
    rng = new(4, Die);
    rng_aw = new(4, 10 + Die);
    rng_w = new(4, 20 + Die);
    rng_ar = new(4, 30 + Die);
    rng_resp = new(4, 40 + Die);
    writes_open = 0;
    reads_open = 0;
    incr_sweep = 0;
    fixed_sweep = 0;
    wrap_sweep = 0;
    page_sweep = 0;
    holdoff_count = 0;
    aw_offer = 1'b0;
    w_offer = 1'b0;
    ar_offer = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion} = '0;
    {wdata, wstrb, wlast} = '0;
  end

  // request generator
  function automatic request_t make_request(input bit is_write);
    request_t request;
    int kind, max_size, page_room, nbytes, span;
    logic [AddrWidth-1:0] base;
    request = '0;
    kind = int'(rng.draw() % 20);
    request.id = IdWidth'(rng.draw() % (int'(cfg.id_range) + 1));
    request.attr = 16'(rng.draw());
    request.holdoff = rng.chance(30) ? 6'(rng.draw()) : 6'd0;

    // bursts of one shape, one 4 KB page each, walking through the OKAY region
    if (cfg.incr_only) begin
      request.burst = BurstIncr;
      request.len = cfg.incr_len;
      request.size = cfg.incr_size;
      request.holdoff = '0;
      request.addr = AddrWidth'(page_sweep % 256) << 12;
      page_sweep++;
      return request;
    end

    if (kind < 3) begin
      request.burst = BurstFixed;
      request.len   = 8'(fixed_sweep % 16);
      fixed_sweep++;
      request.size = 3'(rng.draw() % 6);
    end else if (kind < 6) begin
      request.burst = BurstWrap;
      request.len   = 8'((2 << (wrap_sweep % 4)) - 1);
      wrap_sweep++;
      request.size = 3'(rng.draw() % 6);
    end else begin
      request.burst = BurstIncr;
      if (rng.chance(75)) begin
        request.len = 8'(incr_sweep % 256);
        incr_sweep++;
      end else begin
        request.len = 8'(rng.draw() % 16);
      end
      max_size = 5;
      while (max_size > 0 && (int'(request.len) + 1) << max_size > 4096) max_size--;
      request.size = 3'(rng.chance(50) ? max_size : int'(rng.draw() % (max_size + 1)));
    end
    if (cfg.max_length_log < 8) request.len &= 8'((1 << cfg.max_length_log) - 1);
    if (request.burst == BurstWrap && request.len == 0) request.len = 8'd1;
    nbytes = 1 << request.size;

    base   = AddrWidth'(rng.draw() % 1024) << 10;
    case (rng.draw() % 20)
      0: base[21:20] = 2'd1;
      1: base[21:20] = 2'd2;
      default: base[21:20] = 2'd0;
    endcase
    if (request.burst == BurstIncr) begin
      span = (int'(request.len) + 1) * nbytes;
      page_room = 4096 - span;
      base[11:0] = 12'((rng.draw() % (page_room + 1)) & ~(nbytes - 1));
      if (rng.chance(30)) base[11:0] = base[11:0] | 12'(rng.draw() % nbytes);
    end else if (request.burst == BurstWrap) begin
      base[11:0] = 12'(rng.draw() & ~(nbytes - 1));
    end else begin
      base[11:0] = 12'(rng.draw() % (4096 - nbytes + 1));
    end
    request.addr = base;
    return request;
  endfunction

  // requests are prepared in reset too, so the first ones are offered from the cycle reset ends
  always @(posedge clk) begin
    if (resets != generator_resets) begin
      generator_resets = resets;
      abandoned <= issued - completed;
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      writes_open = 0;
      reads_open  = 0;
    end
    if (issued < cfg.transactions) begin
      bit is_write;
      int open_limit;
      is_write   = !cfg.read_only && (cfg.write_only || rng.chance(50));
      open_limit = cfg.open_limit != 0 ? int'(cfg.open_limit) : Outstanding + 4;
      if (is_write ? writes_open < open_limit : reads_open < open_limit) begin
        request_t request;
        bit free;
        free = 1'b0;
        for (int attempt = 0; attempt < 8 && !free; attempt++) begin
          request = make_request(is_write);
          free = tbm_axi_conflict(
            Die,
            int'(is_write),
            longint'(request.addr),
            int'(request.len),
            int'(request.size),
            int'(request.burst)
          ) == 0;
        end
        if (free) begin
          issued <= issued + 1;
          if (is_write) begin
            tbm_axi_write(Die, int'(request.id), longint'(request.addr), int'(request.len),
                          int'(request.size), int'(request.burst), int'(request.attr));
            for (int beat = 0; beat <= int'(request.len); beat++) begin
              wbeat_t wbeat;
              logic [BeatBytes-1:0] lanes;
              lanes = BeatBytes'(tbm_lanes(
                longint'(request.addr),
                int'(request.len),
                int'(request.size),
                int'(request.burst),
                beat
              ));
              for (int k = 0; k < BeatWidth / 32; k++) wbeat.data[32*k+:32] = rng.draw();
              wbeat.strb = rng.chance(int'(cfg.partial_percent)) ? lanes & BeatBytes'(rng.draw()) :
                  lanes;
              wbeat.last = beat == int'(request.len);
              tbm_axi_wbeat(Die, wbeat.data, int'(wbeat.strb), int'(wbeat.last));
              w_queue.push_back(wbeat);
            end
            aw_queue.push_back(request);
            writes_open++;
          end else begin
            tbm_axi_read(Die, int'(request.id), longint'(request.addr), int'(request.len),
                         int'(request.size), int'(request.burst), int'(request.attr));
            ar_queue.push_back(request);
            reads_open++;
          end
        end
      end
    end
  end

  // address and data channels
  always @(posedge clk) begin
    if (awvalid === 1'b1 && awready === 1'b1) aw_offer <= 1'b0;
    if (resets != aw_resets) begin
      aw_resets = resets;
      aw_offer <= 1'b0;
      holdoff_count = 63;
    end else if (!aw_offer || (awvalid === 1'b1 && awready === 1'b1)) begin
      if (aw_queue.size() > 0 && holdoff_count < int'(aw_queue[0].holdoff)) begin
        holdoff_count++;
      end else if (aw_queue.size() > 0 && rng_aw.chance(int'(cfg.valid_percent))) begin
        request_t request;
        request = aw_queue.pop_front();
        holdoff_count = 0;
        {awid, awaddr, awlen, awsize, awburst} <= {
          request.id, request.addr, request.len, request.size, request.burst
        };
        {awlock, awcache, awprot, awqos, awregion} <= {
          request.attr[0],
          request.attr[4:1],
          request.attr[7:5],
          request.attr[11:8],
          request.attr[15:12]
        };
        aw_offer <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wvalid === 1'b1 && wready === 1'b1) w_offer <= 1'b0;
    if (resets != w_resets) begin
      w_resets = resets;
      w_offer <= 1'b0;
    end else if (!w_offer || (wvalid === 1'b1 && wready === 1'b1)) begin
      // a nonzero W stop holds the W channel before that beat of the run
      if (w_queue.size() > 0 && (cfg.w_stop == 0 || w_offered < int'(cfg.w_stop)) && rng_w.chance(
              int'(cfg.valid_percent)
          )) begin
        wbeat_t wbeat;
        wbeat = w_queue.pop_front();
        {wdata, wstrb, wlast} <= {wbeat.data, wbeat.strb, wbeat.last};
        w_offer <= 1'b1;
        w_offered++;
      end
    end
  end

  always @(posedge clk) begin
    if (arvalid === 1'b1 && arready === 1'b1) ar_offer <= 1'b0;
    if (resets != ar_resets) begin
      ar_resets = resets;
      ar_offer <= 1'b0;
    end else if (!ar_offer || (arvalid === 1'b1 && arready === 1'b1)) begin
      if (ar_queue.size() > 0 && rng_ar.chance(int'(cfg.valid_percent))) begin
        request_t request;
        request = ar_queue.pop_front();
        {arid, araddr, arlen, arsize, arburst} <= {
          request.id, request.addr, request.len, request.size, request.burst
        };
        {arlock, arcache, arprot, arqos, arregion} <= {
          request.attr[0],
          request.attr[4:1],
          request.attr[7:5],
          request.attr[11:8],
          request.attr[15:12]
        };
        ar_offer <= 1'b1;
      end
    end
  end

  // port occupancy and W ahead of AW
  int   port_reads = 0;
  int   port_writes = 0;
  int   aw_taken = 0;
  int   w_firsts = 0;
  logic w_in_burst = 1'b0;

  always @(posedge clk) begin
    int reads_now, writes_now;
    if (resets != port_resets) begin
      port_resets = resets;
      port_reads = 0;
      port_writes = 0;
      aw_taken = 0;
      w_firsts = 0;
      w_in_burst = 1'b0;
    end
    reads_now  = port_reads;
    writes_now = port_writes;
    if (rst_n === 1'b1) begin
      running = 1'b1;
      if (arvalid === 1'b1 && arready === 1'b1) begin
        reads_now++;
        tbm_axi_accept(Die, 1, longint'($time));
      end
      if (awvalid === 1'b1 && awready === 1'b1) tbm_axi_accept(Die, 0, longint'($time));
      if (rvalid === 1'b1 && rready === 1'b1 && rlast === 1'b1) reads_now--;
      if (awvalid === 1'b1 && awready === 1'b1) writes_now++;
      if (bvalid === 1'b1 && bready === 1'b1) writes_now--;
      if (wvalid === 1'b1 && wready === 1'b1) begin
        if (wlast) tbm_axi_wlast(Die, longint'($time));
        if (!w_in_burst && w_firsts >= aw_taken) w_leads <= w_leads + 1;
        if (!w_in_burst) w_firsts++;
        w_in_burst = !wlast;
      end
      if (awvalid === 1'b1 && awready === 1'b1) aw_taken++;
    end
    if (reads_now > 32 || writes_now > 32)
      $display(
          "Error: die %0d: %0d reads and %0d writes outstanding at the subordinate port (%0t: ar %b%b, r %b%b%b, aw %b%b, b %b%b)",
          Die,
          reads_now,
          writes_now,
          $time,
          arvalid,
          arready,
          rvalid,
          rready,
          rlast,
          awvalid,
          awready,
          bvalid,
          bready
      );
    if (reads_now > int'(most_reads)) most_reads <= 8'(reads_now);
    if (writes_now > int'(most_writes)) most_writes <= 8'(writes_now);
    port_reads  = reads_now;
    port_writes = writes_now;
  end

  // a reset of the die in mid-traffic drops every request at the next edge, and the model forgets them
  always @(negedge rst_n) if (running) resets++;

  // responses, each beat with the time it was first offered
  longint b_started = 0;
  longint r_started = 0;
  bit b_held = 1'b0;
  bit r_held = 1'b0;

  always @(posedge clk) begin
    int done, failed;
    done   = 0;
    failed = 0;
    if (rst_n === 1'b1 && bvalid === 1'b1 && !b_held) b_started = longint'($time);
    if (rst_n === 1'b1 && rvalid === 1'b1 && !r_held) r_started = longint'($time);
    b_held = rst_n === 1'b1 && bvalid === 1'b1 && bready !== 1'b1;
    r_held = rst_n === 1'b1 && rvalid === 1'b1 && rready !== 1'b1;
    if (rst_n === 1'b1 && bvalid === 1'b1 && bready === 1'b1) begin
      if (tbm_axi_b(Die, int'(bid), int'(bresp), b_started) != 0) begin
        failed++;
        $display("Error: die %0d: B id %0d resp %0d differs from the model", Die, bid, bresp);
      end
      done++;
      b_responses <= b_responses + 1;
      writes_open--;
    end
    if (rst_n === 1'b1 && rvalid === 1'b1 && rready === 1'b1) begin
      if (tbm_axi_r(Die, int'(rid), rdata, int'(rresp), int'(rlast), r_started) != 0) begin
        failed++;
        $display("Error: die %0d: R id %0d resp %0d last %0d differs from the model", Die, rid,
                 rresp, rlast);
      end
      if (rlast) begin
        done++;
        reads_open--;
      end
    end
    completed <= completed + 32'(done);
    failures <= failures + 32'(failed);
    bready <= rng_resp.chance(int'(cfg.ready_percent));
    rready <= rng_resp.chance(int'(cfg.ready_percent));
  end

endmodule
