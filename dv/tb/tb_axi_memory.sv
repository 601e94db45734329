`timescale 1ns / 1ps

module tb_axi_memory #(
    parameter int Die = 0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  tb_pkg::axi_memory_cfg_t                         cfg,
    output int                                              errors,
    input  logic                    [  tb_pkg::IdWidth-1:0] awid,
    input  logic                    [tb_pkg::AddrWidth-1:0] awaddr,
    input  logic                    [                  7:0] awlen,
    input  logic                    [                  2:0] awsize,
    input  logic                    [                  1:0] awburst,
    input  logic                                            awlock,
    input  logic                    [                  3:0] awcache,
    input  logic                    [                  2:0] awprot,
    input  logic                    [                  3:0] awqos,
    input  logic                    [                  3:0] awregion,
    input  logic                                            awvalid,
    output logic                                            awready,
    input  logic                    [tb_pkg::BeatWidth-1:0] wdata,
    input  logic                    [tb_pkg::BeatBytes-1:0] wstrb,
    input  logic                                            wlast,
    input  logic                                            wvalid,
    output logic                                            wready,
    output logic                    [  tb_pkg::IdWidth-1:0] bid,
    output logic                    [                  1:0] bresp,
    output logic                                            bvalid,
    input  logic                                            bready,
    input  logic                    [  tb_pkg::IdWidth-1:0] arid,
    input  logic                    [tb_pkg::AddrWidth-1:0] araddr,
    input  logic                    [                  7:0] arlen,
    input  logic                    [                  2:0] arsize,
    input  logic                    [                  1:0] arburst,
    input  logic                                            arlock,
    input  logic                    [                  3:0] arcache,
    input  logic                    [                  2:0] arprot,
    input  logic                    [                  3:0] arqos,
    input  logic                    [                  3:0] arregion,
    input  logic                                            arvalid,
    output logic                                            arready,
    output logic                    [  tb_pkg::IdWidth-1:0] rid,
    output logic                    [tb_pkg::BeatWidth-1:0] rdata,
    output logic                    [                  1:0] rresp,
    output logic                                            rlast,
    output logic                                            rvalid,
    input  logic                                            rready
);
  import tb_pkg::*;

  random_source rng;
  random_source rng_b;
  random_source rng_r;

  localparam int ReadSlots = 64;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [7:0]           beat;
    logic [31:0]          due;
  } burst_t;

  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } wbeat_t;

  burst_t writes[$];
  burst_t reads[$];
  burst_t responses[$];
  wbeat_t wbeats[$];
  int cycle;
  int r_index;
  int b_index;

  function automatic int oldest_of_random(ref burst_t list[$], input int now,
                                          input random_source source);
    int pick;
    pick = int'(source.draw() % list.size());
    for (int k = 0; k < list.size(); k++)
    if (list[k].id == list[pick].id) return int'(list[k].due) <= now ? k : -1;
    return -1;
  endfunction

  initial begin
    rng = new(5, Die);
    rng_b = new(5, 10 + Die);
    rng_r = new(5, 20 + Die);
    errors = 0;
    cycle = 0;
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    rvalid = 1'b0;
    {bid, bresp, rid, rdata, rresp, rlast} = '0;
    r_index = -1;
    b_index = -1;
  end

  // requests
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1 && awvalid === 1'b1 && awready === 1'b1) begin
      burst_t request;
      request = '{awid, awaddr, awlen, awsize, awburst, 8'd0, 32'd0};
      if (tbm_mem_aw(
              Die,
              int'(awid),
              longint'(awaddr),
              int'(awlen),
              int'(awsize),
              int'(awburst),
              int'({awregion, awqos, awprot, awcache, awlock})
          ) != 0) begin
        errors++;
        $display("Error: die %0d: AW at the manager port differs from the request", Die);
      end
      writes.push_back(request);
    end
    if (rst_n === 1'b1 && wvalid === 1'b1 && wready === 1'b1) begin
      if (tbm_mem_w(Die, wdata, int'(wstrb), int'(wlast)) != 0) begin
        errors++;
        $display("Error: die %0d: W beat at the manager port differs from the request", Die);
      end
      wbeats.push_back('{wdata, wstrb, wlast});
    end
    if (rst_n === 1'b1 && arvalid === 1'b1 && arready === 1'b1) begin
      burst_t request;
      request = '{
          arid,
          araddr,
          arlen,
          arsize,
          arburst,
          8'd0,
          cycle + int'(rng.draw() % (int'(cfg.max_delay) + 1))
      };
      if (tbm_mem_ar(
              Die,
              int'(arid),
              longint'(araddr),
              int'(arlen),
              int'(arsize),
              int'(arburst),
              int'({arregion, arqos, arprot, arcache, arlock})
          ) != 0) begin
        errors++;
        $display("Error: die %0d: AR at the manager port differs from the request", Die);
      end
      reads.push_back(request);
    end

    // write data into memory
    while (writes.size() > 0 && wbeats.size() > 0) begin
      wbeat_t wbeat;
      wbeat = wbeats.pop_front();
      tbm_mem_write(Die, longint'(writes[0].addr), int'(writes[0].len), int'(writes[0].size),
                    int'(writes[0].burst), int'(writes[0].beat), wbeat.data, int'(wbeat.strb));
      if (wbeat.last != (writes[0].beat == writes[0].len)) begin
        errors++;
        $display("Error: die %0d: WLAST %0d on beat %0d of a burst of %0d", Die, wbeat.last,
                 writes[0].beat, int'(writes[0].len) + 1);
      end
      if (writes[0].beat == writes[0].len) begin
        burst_t done;
        done = writes.pop_front();
        done.due = cycle + int'(rng.draw() % (int'(cfg.max_delay) + 1));
        responses.push_back(done);
      end else begin
        writes[0].beat++;
      end
    end

    awready <= rng.chance(int'(cfg.ready_percent));
    wready  <= rng.chance(int'(cfg.ready_percent));
    arready <= reads.size() < ReadSlots && rng.chance(int'(cfg.ready_percent));

    // a reset of the die empties the fabric
    if (rst_n !== 1'b1) begin
      writes.delete();
      reads.delete();
      responses.delete();
      wbeats.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
    end
  end

  // write responses, out of order across IDs
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      bvalid <= 1'b0;
      b_index = -1;
    end else if (bvalid && bready === 1'b1) begin
      bvalid <= 1'b0;
      responses.delete(b_index);
      b_index = -1;
    end
    if (rst_n === 1'b1 && b_index < 0 && responses.size() > 0 && rng_b.chance(
            int'(cfg.valid_percent)
        )) begin
      b_index = oldest_of_random(responses, cycle, rng_b);
      if (b_index >= 0) begin
        bid <= responses[b_index].id;
        bresp <= 2'(tbm_mem_resp(longint'(responses[b_index].addr)));
        bvalid <= 1'b1;
      end
    end
  end

  // read data, interleaved across IDs beat by beat, or whole bursts in arrival order
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      rvalid <= 1'b0;
      r_index = -1;
    end else if (rvalid && rready === 1'b1) begin
      rvalid <= 1'b0;
      if (reads[r_index].beat == reads[r_index].len) reads.delete(r_index);
      else reads[r_index].beat++;
      r_index = -1;
    end
    if (rst_n === 1'b1 && r_index < 0 && reads.size() > 0 && rng_r.chance(
            int'(cfg.valid_percent)
        )) begin
      if (cfg.whole_bursts) r_index = int'(reads[0].due) <= cycle ? 0 : -1;
      else r_index = oldest_of_random(reads, cycle, rng_r);
      if (r_index >= 0) begin
        bit [BeatWidth-1:0] data;
        burst_t request;
        request = reads[r_index];
        tbm_mem_read(Die, longint'(request.addr), int'(request.len), int'(request.size),
                     int'(request.burst), int'(request.beat), data);
        rid <= request.id;
        rdata <= data;
        rresp <= 2'(tbm_mem_resp(longint'(request.addr)));
        rlast <= request.beat == request.len;
        rvalid <= 1'b1;
      end
    end
  end

endmodule
