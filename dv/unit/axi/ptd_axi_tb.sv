module ptd_axi_tb;
  import ptd_pkg::*;

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned PAGES = 64;
  localparam int unsigned PAGE_SLVERR = 60;
  localparam int unsigned PAGE_DECERR = 61;
  localparam int unsigned PAGE_EXOKAY = 62;
  localparam int unsigned PAGE_SLOW = 63;
  localparam int unsigned NORMAL_PAGES = 60;
  localparam int unsigned SLOW_ID = 63;
  localparam int unsigned SLOW_LATENCY = 600;
  localparam longint unsigned WATCHDOG_CYCLES = 64'd3_000_000;
  localparam int unsigned STALL_CYCLES = 40_000;

  class txn_c;
    bit write;
    bit [AXI_ID_W-1:0] id;
    bit [63:0] addr;
    int unsigned len;
    int unsigned size;
    bit [1:0] burst;
    int unsigned page;
    bit [AXI_DATA_W-1:0] data[];
    bit [AXI_STRB_W-1:0] strb[];
    bit [1:0] resp[];
    int unsigned beat;
    int unsigned w_sent;
    int unsigned w_gate;
    int unsigned aw_delay;
    bit may_fail;
    bit must_fail;
    bit done;
    longint unsigned taken_at;
    longint unsigned data_at;
    longint unsigned done_at;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic fsm_cut = 1'b0;
  logic fsm_link_up = 1'b0;
  logic fsm_failed = 1'b0;
  longint unsigned cycle = 0;
  int unsigned seed = 1;

  always #5 clk = ~clk;

  // a LINK_UP step that ends without a session
  logic link_up_abort = 1'b0;
  logic fsm_rx_restart;

  // The far die can be active while this one is still in LINK_UP, and is cut on its own when the
  // step ends without a session.
  logic peer_link_up = 1'b0;
  logic peer_cut = 1'b0;
  logic sub_link_up, sub_cut;

  assign fsm_rx_restart = fsm_cut || link_up_abort;
  assign sub_link_up = fsm_link_up || peer_link_up;
  assign sub_cut = fsm_cut || peer_cut;

  // subordinate port
  logic [AXI_ID_W-1:0] s_awid, s_arid, s_bid, s_rid;
  logic [AXI_ADDR_W-1:0] s_awaddr, s_araddr;
  logic [7:0] s_awlen, s_arlen;
  logic [2:0] s_awsize, s_arsize;
  logic [1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  logic [AXI_DATA_W-1:0] s_wdata, s_rdata;
  logic [AXI_STRB_W-1:0] s_wstrb;

  // manager port
  logic [AXI_ID_W-1:0] m_awid, m_arid, m_bid, m_rid;
  logic [AXI_ADDR_W-1:0] m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic m_awlock, m_arlock;
  logic [3:0] m_awcache, m_arcache, m_awqos, m_arqos, m_awregion, m_arregion;
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [AXI_DATA_W-1:0] m_wdata, m_rdata;
  logic [AXI_STRB_W-1:0] m_wstrb;

  // channel ports
  txc_offer_t req_offer, rsp_offer;
  txc_beat_t req_beat, rsp_beat;
  logic req_grant, rsp_grant, req_pop, rsp_pop;
  logic [SEG_LEN_W-1:0] req_grant_len, rsp_grant_len;
  rx_entry_t req_entry, rsp_entry;
  logic req_entry_valid, req_entry_ready, rsp_entry_valid, rsp_entry_ready;
  int unsigned grant_rate = 70;
  int unsigned pop_rate = 80;
  bit req_grant_stop = 1'b0;
  logic [1:0] mgr_corrected, mgr_uncorrectable;
  logic mgr_loss;
  logic [1:0] sub_corrected, sub_uncorrectable;
  logic sub_loss;

  ptd_axi_sub u_sub (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .s_axi_awid          (s_awid),
      .s_axi_awaddr        (s_awaddr),
      .s_axi_awlen         (s_awlen),
      .s_axi_awsize        (s_awsize),
      .s_axi_awburst       (s_awburst),
      .s_axi_awlock        (1'b0),
      .s_axi_awcache       (4'h3),
      .s_axi_awprot        (3'h2),
      .s_axi_awqos         (4'h5),
      .s_axi_awregion      (4'h9),
      .s_axi_awvalid       (s_awvalid),
      .s_axi_awready       (s_awready),
      .s_axi_wdata         (s_wdata),
      .s_axi_wstrb         (s_wstrb),
      .s_axi_wlast         (s_wlast),
      .s_axi_wvalid        (s_wvalid),
      .s_axi_wready        (s_wready),
      .s_axi_bid           (s_bid),
      .s_axi_bresp         (s_bresp),
      .s_axi_bvalid        (s_bvalid),
      .s_axi_bready        (s_bready),
      .s_axi_arid          (s_arid),
      .s_axi_araddr        (s_araddr),
      .s_axi_arlen         (s_arlen),
      .s_axi_arsize        (s_arsize),
      .s_axi_arburst       (s_arburst),
      .s_axi_arlock        (1'b1),
      .s_axi_arcache       (4'hA),
      .s_axi_arprot        (3'h5),
      .s_axi_arqos         (4'hC),
      .s_axi_arregion      (4'h6),
      .s_axi_arvalid       (s_arvalid),
      .s_axi_arready       (s_arready),
      .s_axi_rid           (s_rid),
      .s_axi_rdata         (s_rdata),
      .s_axi_rresp         (s_rresp),
      .s_axi_rlast         (s_rlast),
      .s_axi_rvalid        (s_rvalid),
      .s_axi_rready        (s_rready),
      .br_ta_offer         (req_offer),
      .br_pk_beat          (req_beat),
      .ta_br_grant         (req_grant),
      .ta_br_grant_len     (req_grant_len),
      .pk_br_pop           (req_pop),
      .vb_br_entry         (rsp_entry),
      .vb_br_valid         (rsp_entry_valid),
      .br_vb_ready         (rsp_entry_ready),
      .fsm_cut             (sub_cut),
      .fsm_link_up         (sub_link_up),
      .fsm_failed          (fsm_failed),
      .br_reg_corrected    (sub_corrected),
      .br_reg_uncorrectable(sub_uncorrectable),
      .br_fsm_loss         (sub_loss)
  );

  ptd_axi_mgr u_mgr (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .m_axi_awid          (m_awid),
      .m_axi_awaddr        (m_awaddr),
      .m_axi_awlen         (m_awlen),
      .m_axi_awsize        (m_awsize),
      .m_axi_awburst       (m_awburst),
      .m_axi_awlock        (m_awlock),
      .m_axi_awcache       (m_awcache),
      .m_axi_awprot        (m_awprot),
      .m_axi_awqos         (m_awqos),
      .m_axi_awregion      (m_awregion),
      .m_axi_awvalid       (m_awvalid),
      .m_axi_awready       (m_awready),
      .m_axi_wdata         (m_wdata),
      .m_axi_wstrb         (m_wstrb),
      .m_axi_wlast         (m_wlast),
      .m_axi_wvalid        (m_wvalid),
      .m_axi_wready        (m_wready),
      .m_axi_bid           (m_bid),
      .m_axi_bresp         (m_bresp),
      .m_axi_bvalid        (m_bvalid),
      .m_axi_bready        (m_bready),
      .m_axi_arid          (m_arid),
      .m_axi_araddr        (m_araddr),
      .m_axi_arlen         (m_arlen),
      .m_axi_arsize        (m_arsize),
      .m_axi_arburst       (m_arburst),
      .m_axi_arlock        (m_arlock),
      .m_axi_arcache       (m_arcache),
      .m_axi_arprot        (m_arprot),
      .m_axi_arqos         (m_arqos),
      .m_axi_arregion      (m_arregion),
      .m_axi_arvalid       (m_arvalid),
      .m_axi_arready       (m_arready),
      .m_axi_rid           (m_rid),
      .m_axi_rdata         (m_rdata),
      .m_axi_rresp         (m_rresp),
      .m_axi_rlast         (m_rlast),
      .m_axi_rvalid        (m_rvalid),
      .m_axi_rready        (m_rready),
      .br_ta_offer         (rsp_offer),
      .br_pk_beat          (rsp_beat),
      .ta_br_grant         (rsp_grant),
      .ta_br_grant_len     (rsp_grant_len),
      .pk_br_pop           (rsp_pop),
      .vb_br_entry         (req_entry),
      .vb_br_valid         (req_entry_valid),
      .br_vb_ready         (req_entry_ready),
      .fsm_cut             (fsm_cut),
      .fsm_rx_restart      (fsm_rx_restart),
      .fsm_link_up         (fsm_link_up),
      .fsm_failed          (fsm_failed),
      .br_reg_corrected    (mgr_corrected),
      .br_reg_uncorrectable(mgr_uncorrectable),
      .br_fsm_loss         (mgr_loss)
  );

  ptd_axi_tb_link #(
      .SEED(11)
  ) u_req_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer      (req_offer),
      .beat       (req_beat),
      .grant      (req_grant),
      .grant_len  (req_grant_len),
      .pop        (req_pop),
      .entry      (req_entry),
      .entry_valid(req_entry_valid),
      .entry_ready(req_entry_ready),
      .cut        (fsm_rx_restart || peer_cut),
      .link_up    (sub_link_up),
      .grant_rate (req_grant_stop ? 0 : grant_rate),
      .pop_rate   (pop_rate)
  );

  ptd_axi_tb_link #(
      .SEED(23)
  ) u_rsp_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer      (rsp_offer),
      .beat       (rsp_beat),
      .grant      (rsp_grant),
      .grant_len  (rsp_grant_len),
      .pop        (rsp_pop),
      .entry      (rsp_entry),
      .entry_valid(rsp_entry_valid),
      .entry_ready(rsp_entry_ready),
      .cut        (fsm_cut),
      .link_up    (fsm_link_up),
      .grant_rate (grant_rate),
      .pop_rate   (pop_rate)
  );

  `include "ptd_axi_tb_upset_sub.svh"

  // Loop bounds are variables so that the simulator does not unroll the byte loops, which
  // otherwise multiplies the size of the compiled model several times.
  int unsigned id_count = IDS;
  int unsigned byte_count = AXI_STRB_W;
  int unsigned word_count = AXI_DATA_W / 32;
  int unsigned page_count = PAGES;

  // random numbers, identical in every simulator
  int unsigned rng_gen, rng_drv, rng_mem;

  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned pick(inout int unsigned state, input int unsigned range);
    return xorshift(state) % range;
  endfunction

  // address helpers
  function automatic bit [63:0] page_base(int unsigned page);
    bit [63:0] base;
    base = 64'(page) << 12;
    base[63:48] = 16'(page * 40503 + 16'h5A17);
    base[47:32] = 16'(page * 2654 + 16'h0C31);
    return base;
  endfunction

  function automatic bit [63:0] beat_addr(txn_c t, int unsigned i);
    bit [63:0] bytes, lower, a;
    bytes = 64'(1) << t.size;
    case (t.burst)
      BURST_FIXED: a = t.addr;
      BURST_WRAP: begin
        lower = t.addr & ~((bytes * 64'(t.len + 1)) - 1);
        a = t.addr + bytes * 64'(i);
        if (a >= lower + bytes * 64'(t.len + 1)) a = a - bytes * 64'(t.len + 1);
      end
      default: a = t.addr + bytes * 64'(i);
    endcase
    return a;
  endfunction

  function automatic bit [AXI_STRB_W-1:0] lanes(txn_c t, int unsigned i);
    bit [63:0] a;
    bit [AXI_STRB_W-1:0] mask;
    a = beat_addr(t, i);
    mask = '0;
    for (int b = 0; b < (1 << t.size); b++) mask[(a[4:0]+b)%AXI_STRB_W] = 1'b1;
    return mask;
  endfunction

  function automatic bit [7:0] fill_byte(bit [63:0] a);
    bit [63:0] h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return h[63:56] ^ h[23:16];
  endfunction

  function automatic bit [1:0] page_resp(int unsigned page, bit write, int unsigned i);
    bit [1:0] code;
    case (page)
      PAGE_SLVERR: code = RESP_SLVERR;
      PAGE_DECERR: code = RESP_DECERR;
      PAGE_EXOKAY: code = RESP_EXOKAY;
      default: code = RESP_OKAY;
    endcase
    if (!write && i[0]) code = RESP_OKAY;
    return code;
  endfunction

  // memory behind the manager port and the reference copy
  bit [7:0] mem[bit [63:0]];
  bit [7:0] ref_mem[bit [63:0]];

  function automatic bit [7:0] mem_byte(bit [63:0] a);
    return mem.exists(a) ? mem[a] : fill_byte(a);
  endfunction

  function automatic bit [7:0] ref_byte(bit [63:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : fill_byte(a);
  endfunction

  // manager model state
  txn_c aw_queue[$], w_queue[$], ar_queue[$];
  txn_c exp_b[IDS][$];
  txn_c exp_r[IDS][$];
  txn_c all_txns[$];
  int page_writer[PAGES];
  int page_readers[PAGES];
  bit page_dirty[PAGES];
  int unsigned issued = 0, completed = 0;
  int port_reads = 0, port_writes = 0;
  int unsigned checked_bytes = 0, checked_resp = 0, checked_fail = 0, errors = 0;
  longint unsigned last_progress = 0;
  bit gen_enable = 1'b0;
  int unsigned gen_target = 0, gen_count = 0;
  int unsigned gen_max_len = 256;
  bit gen_writes_only = 1'b0;
  bit slow_memory = 1'b0;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic void unlock(txn_c t);
    if (t.write) begin
      if (t.may_fail || t.must_fail) page_dirty[t.page] = 1'b1;
      else page_writer[t.page] = 0;
    end else begin
      page_readers[t.page]--;
    end
  endfunction

  function automatic txn_c make_txn(bit write, int unsigned page, int unsigned max_len);
    txn_c t;
    int unsigned kind, bytes, span, offset;
    t = new();
    t.write = write;
    t.page = page;
    t.id = AXI_ID_W'(pick(rng_gen, 4) == 0 ? pick(rng_gen, SLOW_ID) : pick(rng_gen, 6));
    kind = pick(rng_gen, 10);
    if (kind < 2) begin
      t.burst = BURST_FIXED;
      t.len   = pick(rng_gen, 16);
      t.size  = pick(rng_gen, 6);
    end else if (kind < 4) begin
      t.burst = BURST_WRAP;
      t.len   = (2 << pick(rng_gen, 4)) - 1;
      t.size  = pick(rng_gen, 6);
    end else begin
      t.burst = BURST_INCR;
      case (pick(
          rng_gen, 8
      ))
        0, 1, 2, 3: t.len = pick(rng_gen, 8);
        4, 5: t.len = pick(rng_gen, 64);
        default: t.len = pick(rng_gen, max_len);
      endcase
      t.size = pick(rng_gen, 6);
      while ((t.len + 1) << t.size > 4096) t.size--;
    end
    if (t.len >= max_len) t.len = max_len - 1;
    bytes  = 1 << t.size;
    span   = (t.burst == BURST_FIXED) ? bytes : bytes * (t.len + 1);
    offset = pick(rng_gen, 4096 / span) * span;
    if (t.burst == BURST_WRAP) offset += pick(rng_gen, t.len + 1) * bytes;
    t.addr = page_base(page) + 64'(offset);
    t.data = new[t.len + 1];
    t.strb = new[t.len + 1];
    t.resp = new[t.len + 1];
    t.w_gate = 1000;
    t.aw_delay = pick(rng_gen, 5) == 0 ? pick(rng_gen, 40) : 0;
    for (int i = 0; i <= t.len; i++) begin
      bit [AXI_STRB_W-1:0] mask;
      mask = lanes(t, i);
      t.resp[i] = page_resp(page, write, i);
      if (write) begin
        for (int w = 0; w < word_count; w++) t.data[i][32*w+:32] = xorshift(rng_gen);
        t.strb[i] = mask;
        if (pick(rng_gen, 3) == 0) begin
          for (int w = 0; w < 1; w++) t.strb[i][32*w+:32] &= xorshift(rng_gen);
        end
      end else begin
        for (int b = 0; b < byte_count; b++) begin
          if (mask[b])
            t.data[i][8*b+:8] = ref_byte(beat_addr(t, i) - 64'(beat_addr(t, i) % 32) + 64'(b));
        end
        t.strb[i] = mask;
      end
    end
    return t;
  endfunction

  task automatic issue(txn_c t);
    if (t.page < PAGES) begin
      if (t.write) page_writer[t.page] = 1;
      else page_readers[t.page]++;
    end
    if (fsm_failed) t.must_fail = 1'b1;
    all_txns.push_back(t);
    if (t.write) begin
      aw_queue.push_back(t);
      w_queue.push_back(t);
    end else begin
      ar_queue.push_back(t);
    end
    issued++;
  endtask

  // random generator
  always @(posedge clk) begin
    if (rst_n && gen_enable && gen_count < gen_target && pick(
            rng_gen, 4
        ) != 0 && issued - completed < 80) begin
      bit write;
      int unsigned page;
      write = gen_writes_only || pick(rng_gen, 2) == 0;
      page  = pick(rng_gen, 16) == 0 ? PAGE_SLVERR + pick(rng_gen, 3) : pick(rng_gen, NORMAL_PAGES);
      if (page_writer[page] == 0 && !page_dirty[page] && (!write || page_readers[page] == 0)) begin
        issue(make_txn(write, page, gen_max_len));
        gen_count++;
      end
    end
  end

  // manager channel drivers
  int unsigned aw_wait = 0;
  bit bready_q, rready_q;
  bit ready_hold = 1'b0;
  assign s_bready = bready_q;
  assign s_rready = rready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_awvalid <= 1'b0;
      s_wvalid <= 1'b0;
      s_arvalid <= 1'b0;
      bready_q <= 1'b0;
      rready_q <= 1'b0;
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst} <= '0;
      {s_arid, s_araddr, s_arlen, s_arsize, s_arburst} <= '0;
      {s_wdata, s_wstrb, s_wlast} <= '0;
    end else begin
      // handshakes seen at this edge
      if (s_awvalid && s_awready) begin
        txn_c t;
        t = aw_queue.pop_front();
        if (fsm_failed) t.must_fail = 1'b1;
        t.taken_at = cycle;
        exp_b[t.id].push_back(t);
        port_writes++;
        aw_wait = 0;
      end
      if (s_arvalid && s_arready) begin
        txn_c t;
        t = ar_queue.pop_front();
        if (fsm_failed) t.must_fail = 1'b1;
        t.taken_at = cycle;
        exp_r[t.id].push_back(t);
        port_reads++;
      end
      if (s_wvalid && s_wready) begin
        w_queue[0].w_sent++;
        if (w_queue[0].w_sent == w_queue[0].len + 1) begin
          w_queue[0].data_at = cycle;
          void'(w_queue.pop_front());
        end
      end
      if (s_bvalid && s_bready) check_b();
      if (s_rvalid && s_rready) check_r();
      if (port_reads > AXI_OUTSTANDING || port_writes > AXI_OUTSTANDING) begin
        fail($sformatf("%0d reads and %0d writes outstanding at the port", port_reads, port_writes
             ));
      end
      if (sub_cut) begin
        for (int i = 0; i < id_count; i++) begin
          for (int k = 0; k < exp_b[i].size(); k++) exp_b[i][k].may_fail = 1'b1;
          for (int k = 0; k < exp_r[i].size(); k++) exp_r[i][k].may_fail = 1'b1;
        end
      end

      // address channels
      if (!s_awvalid || s_awready) begin
        s_awvalid <= 1'b0;
        if (aw_queue.size() > 0) begin
          txn_c t;
          t = aw_queue[0];
          if (aw_wait >= t.aw_delay && pick(rng_drv, 4) != 0) begin
            s_awvalid <= 1'b1;
            s_awid <= t.id;
            s_awaddr <= t.addr;
            s_awlen <= 8'(t.len);
            s_awsize <= 3'(t.size);
            s_awburst <= t.burst;
          end else begin
            aw_wait++;
          end
        end
      end
      if (!s_arvalid || s_arready) begin
        s_arvalid <= 1'b0;
        if (ar_queue.size() > 0 && pick(rng_drv, 4) != 0) begin
          s_arvalid <= 1'b1;
          s_arid <= ar_queue[0].id;
          s_araddr <= ar_queue[0].addr;
          s_arlen <= 8'(ar_queue[0].len);
          s_arsize <= 3'(ar_queue[0].size);
          s_arburst <= ar_queue[0].burst;
        end
      end
      if (!s_wvalid || s_wready) begin
        s_wvalid <= 1'b0;
        if (w_queue.size() > 0 && pick(
                rng_drv, 5
            ) != 0 && w_queue[0].w_sent < w_queue[0].w_gate) begin
          s_wvalid <= 1'b1;
          s_wdata  <= w_queue[0].data[w_queue[0].w_sent];
          s_wstrb  <= w_queue[0].strb[w_queue[0].w_sent];
          s_wlast  <= w_queue[0].w_sent == w_queue[0].len;
        end
      end
      bready_q <= pick(rng_drv, 4) != 0 || ready_hold;
      rready_q <= pick(rng_drv, 4) != 0 || ready_hold;
    end
  end

  function automatic bit resp_ok(txn_c t, bit [1:0] got, bit [1:0] expected);
    if (t.must_fail) return got == RESP_SLVERR;
    if (t.may_fail && got == RESP_SLVERR) return 1'b1;
    return got == expected;
  endfunction

  task automatic check_b();
    txn_c t;
    if (exp_b[s_bid].size() == 0) begin
      fail($sformatf("B for id %0d without an outstanding write", s_bid));
      return;
    end
    t = exp_b[s_bid].pop_front();
    if (t.w_sent != t.len + 1) fail($sformatf("B for id %0d before its write data", s_bid));
    if (!resp_ok(t, s_bresp, t.resp[0])) begin
      fail($sformatf(
           "BRESP %0d for id %0d, expected %0d (fail %0d/%0d)",
           s_bresp,
           s_bid,
           t.resp[0],
           t.may_fail,
           t.must_fail
           ));
    end
    if (s_bresp == RESP_SLVERR && (t.may_fail || t.must_fail)) checked_fail++;
    checked_resp++;
    if (s_bresp == RESP_OKAY && !t.may_fail && !t.must_fail && t.page < NORMAL_PAGES) begin
      for (int i = 0; i <= t.len; i++) begin
        bit [63:0] base;
        base = beat_addr(t, i) & ~64'h1F;
        for (int b = 0; b < byte_count; b++)
        if (t.strb[i][b]) ref_mem[base+64'(b)] = t.data[i][8*b+:8];
      end
    end
    t.done = 1'b1;
    t.done_at = cycle;
    unlock(t);
    completed++;
    port_writes--;
    last_progress = cycle;
  endtask

  task automatic check_r();
    txn_c t;
    int unsigned i;
    if (exp_r[s_rid].size() == 0) begin
      fail($sformatf("R for id %0d without an outstanding read", s_rid));
      return;
    end
    t = exp_r[s_rid][0];
    i = t.beat;
    if (!resp_ok(t, s_rresp, t.resp[i])) begin
      fail($sformatf("RRESP %0d for id %0d beat %0d, expected %0d", s_rresp, s_rid, i, t.resp[i]));
    end
    checked_resp++;
    if (s_rresp == RESP_SLVERR && (t.may_fail || t.must_fail)) begin
      checked_fail++;
    end else begin
      for (int b = 0; b < byte_count; b++) begin
        if (t.strb[i][b] && t.page < NORMAL_PAGES) begin
          if (s_rdata[8*b+:8] !== t.data[i][8*b+:8]) begin
            fail($sformatf(
                 "read id %0d addr %h beat %0d byte %0d: %h, expected %h",
                 t.id,
                 t.addr,
                 i,
                 b,
                 s_rdata[8*b+:8],
                 t.data[i][8*b+:8]
                 ));
          end
          checked_bytes++;
        end
      end
    end
    if (s_rlast != (i == t.len))
      fail($sformatf("RLAST %0d on beat %0d of %0d, id %0d", s_rlast, i, t.len, t.id));
    t.beat++;
    if (i == t.len) begin
      void'(exp_r[s_rid].pop_front());
      port_reads--;
      t.done = 1'b1;
      t.done_at = cycle;
      unlock(t);
      completed++;
    end
    last_progress = cycle;
  endtask

  // memory model behind the manager port
  typedef struct {
    bit [AXI_ID_W-1:0] id;
    bit [63:0] addr;
    int unsigned len;
    int unsigned size;
    bit [1:0] burst;
  } mem_cmd_t;

  typedef struct {
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_STRB_W-1:0] strb;
    bit last;
  } mem_wbeat_t;

  class mem_txn_c;
    txn_c shape;
    int unsigned page;
    bit [AXI_DATA_W-1:0] data[];
    bit [AXI_STRB_W-1:0] strb[];
    int unsigned beat;
    longint unsigned due;
  endclass

  mem_cmd_t mem_aw[$];
  mem_wbeat_t mem_w[$];
  mem_txn_c mem_b[IDS][$];
  mem_txn_c mem_r[IDS][$];
  int unsigned mem_w_count = 0;
  int unsigned mem_pending = 0;
  int mem_reads_open = 0, mem_writes_open = 0;
  int unsigned zero_strobe_beats = 0;
  int unsigned slow_aw_seen = 0;
  int unsigned mem_requests = 0;
  int unsigned r_choice;
  bit r_active;

  // a few slow responses let the manager port reach its outstanding limits
  function automatic int unsigned mem_latency();
    if (slow_memory) return 300;
    return pick(rng_mem, 8) == 0 ? 150 + pick(rng_mem, 250) : pick(rng_mem, 40);
  endfunction

  function automatic int unsigned addr_page(bit [63:0] a);
    return int'(a[17:12]);
  endfunction

  function automatic txn_c shape_of(mem_cmd_t c);
    txn_c t;
    t = new();
    t.id = c.id;
    t.addr = c.addr;
    t.len = c.len;
    t.size = c.size;
    t.burst = c.burst;
    return t;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready <= 1'b0;
      m_arready <= 1'b0;
      m_bvalid <= 1'b0;
      m_rvalid <= 1'b0;
      {m_bid, m_bresp, m_rid, m_rdata, m_rresp, m_rlast} <= '0;
      r_active = 1'b0;
    end else begin
      if (m_awvalid && m_awready) begin
        mem_cmd_t c;
        c.id = m_awid;
        c.addr = m_awaddr;
        c.len = m_awlen;
        c.size = m_awsize;
        c.burst = m_awburst;
        mem_aw.push_back(c);
        mem_requests++;
        mem_pending++;
        mem_writes_open++;
        if (m_awid == SLOW_ID) slow_aw_seen++;
        if (m_awlock || m_awcache != 4'h3 || m_awprot != 3'h2 || m_awqos != 4'h5 ||
            m_awregion != 4'h9)
          fail("AW attributes not carried");
      end
      if (m_wvalid && m_wready) begin
        mem_wbeat_t w;
        w.data = m_wdata;
        w.strb = m_wstrb;
        w.last = m_wlast;
        mem_w.push_back(w);
        if (m_wstrb == '0) zero_strobe_beats++;
      end
      if (m_arvalid && m_arready) begin
        mem_txn_c r;
        mem_cmd_t c;
        c.id = m_arid;
        c.addr = m_araddr;
        c.len = m_arlen;
        c.size = m_arsize;
        c.burst = m_arburst;
        if (!m_arlock || m_arcache != 4'hA || m_arprot != 3'h5 || m_arqos != 4'hC ||
            m_arregion != 4'h6)
          fail("AR attributes not carried");
        r = new();
        r.shape = shape_of(c);
        r.page = addr_page(c.addr);
        r.data = new[c.len + 1];
        for (int i = 0; i <= c.len; i++) begin
          bit [63:0] base;
          base = beat_addr(r.shape, i) & ~64'h1F;
          for (int b = 0; b < byte_count; b++) r.data[i][8*b+:8] = mem_byte(base + 64'(b));
        end
        r.due = cycle + 64'(mem_latency());
        mem_r[c.id].push_back(r);
        mem_requests++;
        mem_pending++;
        mem_reads_open++;
      end

      // match write data to addresses in order
      while (mem_aw.size() > 0 && mem_w.size() > mem_w_count) begin
        mem_w_count++;
        if (mem_w[mem_w_count-1].last) begin
          mem_txn_c b;
          if (mem_w_count != mem_aw[0].len + 1) fail("WLAST does not match AWLEN at the memory");
          b = new();
          b.shape = shape_of(mem_aw[0]);
          b.page = addr_page(mem_aw[0].addr);
          b.data = new[mem_w_count];
          b.strb = new[mem_w_count];
          for (int i = 0; i < mem_w_count; i++) begin
            b.data[i] = mem_w[0].data;
            b.strb[i] = mem_w[0].strb;
            void'(mem_w.pop_front());
          end
          b.due = cycle + 64'(mem_aw[0].id == SLOW_ID ? SLOW_LATENCY : mem_latency());
          mem_b[mem_aw[0].id].push_back(b);
          void'(mem_aw.pop_front());
          mem_w_count = 0;
        end else if (mem_w_count > mem_aw[0].len) begin
          fail("write burst longer than AWLEN at the memory");
          mem_w_count = 0;
        end
      end

      // write response, the write lands when its response is taken
      if (m_bvalid && m_bready) begin
        mem_txn_c b;
        b = mem_b[m_bid].pop_front();
        if (b.page < NORMAL_PAGES || b.page == PAGE_SLOW) begin
          for (int i = 0; i <= b.shape.len; i++) begin
            bit [63:0] base;
            base = beat_addr(b.shape, i) & ~64'h1F;
            for (int k = 0; k < byte_count; k++)
            if (b.strb[i][k]) mem[base+64'(k)] = b.data[i][8*k+:8];
          end
        end
        mem_pending--;
        mem_writes_open--;
      end
      if (!m_bvalid || m_bready) begin
        int unsigned start;
        m_bvalid <= 1'b0;
        start = pick(rng_mem, IDS);
        for (int k = 0; k < id_count; k++) begin
          int unsigned id;
          id = (start + k) % IDS;
          if (mem_b[id].size() > 0 && mem_b[id][0].due <= cycle && pick(rng_mem, 3) != 0) begin
            m_bvalid <= 1'b1;
            m_bid <= AXI_ID_W'(id);
            m_bresp <= page_resp(mem_b[id][0].page, 1'b1, 0);
            break;
          end
        end
      end

      // read data, interleaved across ids
      if (m_rvalid && m_rready) begin
        mem_txn_c r;
        r = mem_r[m_rid][0];
        r.beat++;
        if (r.beat > r.shape.len) begin
          void'(mem_r[m_rid].pop_front());
          mem_pending--;
          mem_reads_open--;
        end
      end
      if (!m_rvalid || m_rready) begin
        int unsigned start;
        m_rvalid <= 1'b0;
        start = pick(rng_mem, IDS);
        if (r_active && pick(rng_mem, 3) != 0 && mem_r[r_choice].size() > 0) start = r_choice;
        for (int k = 0; k < id_count; k++) begin
          int unsigned id;
          id = (start + k) % IDS;
          if (mem_r[id].size() > 0 && mem_r[id][0].due <= cycle && pick(rng_mem, 4) != 0) begin
            mem_txn_c r;
            bit [AXI_DATA_W-1:0] noise;
            bit [AXI_STRB_W-1:0] mask;
            r = mem_r[id][0];
            mask = lanes(r.shape, r.beat);
            for (int w = 0; w < word_count; w++) noise[32*w+:32] = xorshift(rng_mem);
            for (int b = 0; b < byte_count; b++)
            if (!mask[b]) r.data[r.beat][8*b+:8] = noise[8*b+:8];
            m_rvalid <= 1'b1;
            m_rid <= AXI_ID_W'(id);
            m_rdata <= r.data[r.beat];
            m_rresp <= page_resp(r.page, 1'b0, r.beat);
            m_rlast <= r.beat == r.shape.len;
            r_choice = id;
            r_active = 1'b1;
            break;
          end
        end
      end
      if (mem_reads_open > AXI_OUTSTANDING || mem_writes_open > AXI_OUTSTANDING) begin
        fail($sformatf(
             "%0d reads and %0d writes outstanding at the memory", mem_reads_open, mem_writes_open
             ));
      end
      m_awready <= pick(rng_mem, 4) != 0;
      m_wready  <= pick(rng_mem, 4) != 0;
      m_arready <= pick(rng_mem, 4) != 0;
    end
  end

  task automatic dump_state();
    $display(
        "sub: aw %0d/%0d/%0d w %0d/%0d/%0d open %0d left %0d seg %0d/%0d drop %0d/%0d offer %p",
        u_sub.u_req.aw_wr_q, u_sub.u_req.aw_commit_q, u_sub.u_req.u_aw_queue.fetch_q.ptr,
        u_sub.u_req.w_wr_q, u_sub.u_req.w_commit_q, u_sub.u_req.w_rd_q, u_sub.u_req.open_q,
        u_sub.u_req.open_left_q, u_sub.u_req.seg_wr_q, u_sub.u_req.seg_rd_q,
        u_sub.u_req.w_out_count_q, u_sub.u_req.drop_count_q, req_offer);
    $display("mgr: in %0d/%0d w_open %0d left %0d hold %0d offer %p", u_mgr.u_req.wr_q,
             u_mgr.u_req.rd_q, u_mgr.w_open_q, u_mgr.w_left_q, u_mgr.hold, rsp_offer);
    $display("queues: aw %0d ar %0d w %0d, memory aw %0d w %0d pending %0d", aw_queue.size(),
             ar_queue.size(), w_queue.size(), mem_aw.size(), mem_w.size(), mem_pending);
    if (w_queue.size() > 0)
      $display(
          "w head: id %0d len %0d sent %0d gate %0d",
          w_queue[0].id,
          w_queue[0].len,
          w_queue[0].w_sent,
          w_queue[0].w_gate
      );
    for (int i = 0; i < id_count; i++) begin
      if (exp_b[i].size() > 0) $display("id %0d: %0d writes open", i, exp_b[i].size());
      if (exp_r[i].size() > 0)
        $display(
            "id %0d: %0d reads open, head beat %0d of %0d",
            i,
            exp_r[i].size(),
            exp_r[i][0].beat,
            exp_r[i][0].len
        );
      if (mem_b[i].size() > 0 || mem_r[i].size() > 0)
        $display("memory id %0d: b %0d r %0d", i, mem_b[i].size(), mem_r[i].size());
    end
  endtask

  // outstanding high-water marks
  int unsigned peak_sub_reads = 0, peak_sub_writes = 0, peak_mgr_reads = 0, peak_mgr_writes = 0;

  always @(posedge clk) begin
    if (u_sub.u_rsp.read_total > peak_sub_reads) peak_sub_reads = u_sub.u_rsp.read_total;
    if (u_sub.u_rsp.write_total > peak_sub_writes) peak_sub_writes = u_sub.u_rsp.write_total;
    if (u_mgr.read_total_q > peak_mgr_reads) peak_mgr_reads = u_mgr.read_total_q;
    if (u_mgr.write_total_q > peak_mgr_writes) peak_mgr_writes = u_mgr.write_total_q;
  end

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (issued != completed && cycle - last_progress > STALL_CYCLES) begin
      $error("watchdog: no completion for %0d cycles, %0d of %0d done", STALL_CYCLES, completed,
             issued);
      dump_state();
      $display("TEST FAILED");
      $finish;
    end
  end

  // test phases
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    while (issued != completed || mem_pending != 0 || aw_queue.size() != 0 ||
           ar_queue.size() != 0 || w_queue.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(50);
  endtask

  task automatic resync();
    foreach (mem[a]) ref_mem[a] = mem[a];
    for (int p = 0; p < page_count; p++) begin
      page_dirty[p]  = 1'b0;
      page_writer[p] = 0;
    end
  endtask

  task automatic run_random(int unsigned count);
    gen_target = count;
    gen_count  = 0;
    gen_enable = 1'b1;
    while (gen_count < gen_target) @(posedge clk);
    gen_enable = 1'b0;
    wait_quiet();
  endtask

  task automatic pulse_cut(bit failed);
    @(negedge clk);
    fsm_cut = 1'b1;
    fsm_link_up = 1'b0;
    fsm_failed = failed;
    @(negedge clk);
    fsm_cut = 1'b0;
  endtask

  task automatic run_limits();
    gen_max_len = 4;
    slow_memory = 1'b1;
    gen_writes_only = 1'b1;
    run_random(150);
    gen_writes_only = 1'b0;
    run_random(150);
    slow_memory = 1'b0;
    gen_max_len = 256;
    if (peak_mgr_reads < AXI_OUTSTANDING || peak_mgr_writes < AXI_OUTSTANDING) begin
      fail($sformatf(
           "manager port peaked at %0d reads and %0d writes", peak_mgr_reads, peak_mgr_writes));
    end
    $display("limits case done at cycle %0d", cycle);
  endtask

  // reads pile up in the AR queue while nothing is granted, until ARREADY falls
  task automatic run_held();
    logic [$clog2(AXI_OUTSTANDING):0] held, held_peak;
    held_peak   = '0;
    fsm_link_up = 1'b0;
    for (int k = 0; k < AXI_OUTSTANDING + 8; k++) begin
      issue(make_txn(1'b0, pick(rng_gen, NORMAL_PAGES), 16));
    end
    for (int k = 0; k < 400; k++) begin
      @(posedge clk);
      held = u_sub.u_req.ar_wr_q - u_sub.u_req.ar_commit_q;
      if (held > held_peak) held_peak = held;
    end
    fsm_link_up = 1'b1;
    wait_quiet();
    if (held_peak != AXI_OUTSTANDING) fail($sformatf("AR queue peaked at %0d requests", held_peak));
    $display("held case done at cycle %0d, AR queue peaked at %0d", cycle, held_peak);
  endtask

  task automatic run_dma();
    txn_c w, r;
    int unsigned src, dst;
    src = 3;
    dst = 4;
    w = make_txn(1'b1, dst, 256);
    w.burst = BURST_INCR;
    w.size = 5;
    w.len = 127;
    w.addr = page_base(dst);
    w.data = new[128];
    w.strb = new[128];
    w.resp = new[128];
    for (int i = 0; i < 128; i++) begin
      for (int k = 0; k < word_count; k++) w.data[i][32*k+:32] = xorshift(rng_gen);
      w.strb[i] = '1;
      w.resp[i] = RESP_OKAY;
    end
    w.w_gate   = 64;
    w.aw_delay = 0;
    issue(w);
    while (w.w_sent < 64) @(posedge clk);
    wait_cycles(20);
    r = make_txn(1'b0, src, 256);
    issue(r);
    while (!r.done) @(posedge clk);
    for (int i = 64; i < 128; i++) w.data[i] = r.data[i%(r.len+1)];
    w.w_gate = 1000;
    while (!w.done) @(posedge clk);
    wait_quiet();
    r = make_txn(1'b0, dst, 256);
    r.burst = BURST_INCR;
    r.size = 5;
    r.len = 127;
    r.addr = page_base(dst);
    r.data = new[128];
    r.strb = new[128];
    r.resp = new[128];
    for (int i = 0; i < 128; i++) begin
      r.data[i] = w.data[i];
      r.strb[i] = '1;
      r.resp[i] = RESP_OKAY;
    end
    issue(r);
    wait_quiet();
    $display("dma case done at cycle %0d", cycle);
  endtask

  task automatic run_cut();
    txn_c old_write, new_write;
    int unsigned slow_before, zero_before;
    zero_before = zero_strobe_beats;
    slow_before = slow_aw_seen;
    gen_target  = 60;
    gen_count   = 0;
    gen_enable  = 1'b1;
    wait_cycles(300);
    old_write = make_txn(1'b1, PAGE_SLOW, 16);
    old_write.id = AXI_ID_W'(SLOW_ID);
    old_write.burst = BURST_INCR;
    old_write.size = 5;
    old_write.len = 15;
    old_write.addr = page_base(PAGE_SLOW);
    old_write.data = new[16];
    old_write.strb = new[16];
    old_write.resp = new[16];
    for (int i = 0; i < 16; i++) begin
      for (int k = 0; k < word_count; k++) old_write.data[i][32*k+:32] = xorshift(rng_gen);
      old_write.strb[i] = '1;
      old_write.resp[i] = RESP_OKAY;
    end
    old_write.w_gate = 8;
    issue(old_write);
    while (slow_aw_seen == slow_before) @(posedge clk);
    wait_cycles(100);
    pulse_cut(1'b0);
    old_write.w_gate = 1000;
    gen_enable = 1'b0;
    new_write = make_txn(1'b1, PAGE_SLOW, 16);
    new_write.id = 1;
    new_write.burst = BURST_INCR;
    new_write.size = 5;
    new_write.len = 15;
    new_write.addr = page_base(PAGE_SLOW);
    new_write.data = new[16];
    new_write.strb = new[16];
    new_write.resp = new[16];
    for (int i = 0; i < 16; i++) begin
      for (int k = 0; k < word_count; k++) new_write.data[i][32*k+:32] = xorshift(rng_gen);
      new_write.strb[i] = '1;
      new_write.resp[i] = RESP_OKAY;
    end
    issue(new_write);
    wait_cycles(150);
    fsm_link_up = 1'b1;
    while (!new_write.done) @(posedge clk);
    if (new_write.must_fail || new_write.may_fail) fail("new-session write marked as failing");
    gen_enable = 1'b1;
    while (gen_count < gen_target) @(posedge clk);
    gen_enable = 1'b0;
    wait_quiet();
    if (zero_strobe_beats == zero_before) fail("cut burst was not finished with zero strobes");
    for (int i = 0; i < 16; i++) begin
      for (int b = 0; b < byte_count; b++) begin
        if (mem_byte(page_base(PAGE_SLOW) + 64'(32 * i + b)) != new_write.data[i][8*b+:8]) begin
          fail($sformatf("orphaned write overtook the new-session write at beat %0d", i));
          break;
        end
        checked_bytes++;
      end
    end
    resync();
    $display("cut case done at cycle %0d, %0d slverr completions so far", cycle, checked_fail);
  endtask

  task automatic run_failed();
    int unsigned fail_before, done_before;
    gen_target = 40;
    gen_count  = 0;
    gen_enable = 1'b1;
    wait_cycles(200);
    pulse_cut(1'b1);
    wait_cycles(20);
    fail_before = checked_fail;
    done_before = completed;
    gen_target  = gen_count + 40;
    while (gen_count < gen_target) @(posedge clk);
    gen_enable = 1'b0;
    while (issued != completed || aw_queue.size() != 0 || ar_queue.size() != 0 ||
           w_queue.size() != 0) begin
      @(posedge clk);
    end
    if (completed == done_before || checked_fail == fail_before)
      fail("nothing completed while failed");
    foreach (all_txns[k])
      if (all_txns[k].must_fail && !all_txns[k].done) fail("request left open while failed");
    wait_cycles(100);
    fsm_failed = 1'b0;
    wait_cycles(200);
    fsm_link_up = 1'b1;
    wait_quiet();
    resync();
    $display("failed case done at cycle %0d", cycle);
  endtask

  // request grants in order, for the offer rule
  bit order_watch = 1'b0;
  bit grant_kinds[$];

  always @(posedge clk) begin
    if (order_watch && req_grant && !fsm_cut) grant_kinds.push_back(req_offer.kind == KIND_READ);
  end

  // a 16-beat INCR write of whole 32-byte beats to page 5, issued at once
  function automatic txn_c page_write();
    txn_c w;
    w = make_txn(1'b1, 5, 16);
    w.burst = BURST_INCR;
    w.size = 5;
    w.len = 15;
    w.addr = page_base(5);
    w.data = new[16];
    w.strb = new[16];
    w.resp = new[16];
    for (int i = 0; i < 16; i++) begin
      for (int k = 0; k < word_count; k++) w.data[i][32*k+:32] = xorshift(rng_gen);
      w.strb[i] = '1;
      w.resp[i] = RESP_OKAY;
    end
    w.aw_delay = 0;
    return w;
  endfunction

  task automatic run_order();
    txn_c w;
    txn_c r;
    int unsigned last_write, reads_between;
    req_grant_stop = 1'b1;
    w = page_write();
    issue(w);
    for (int k = 0; k < 3; k++) begin
      r = make_txn(1'b0, 6 + k, 1);
      issue(r);
    end

    // the whole burst waits in the subordinate before the first grant
    while (w.w_sent < 16 || aw_queue.size() != 0 || ar_queue.size() != 0) @(posedge clk);
    wait_cycles(10);
    grant_kinds.delete();
    order_watch = 1'b1;
    req_grant_stop = 1'b0;
    wait_quiet();
    order_watch = 1'b0;

    // a read grant is never followed by another read while the write holds a whole segment
    last_write  = 0;
    foreach (grant_kinds[k]) if (!grant_kinds[k]) last_write = k;
    reads_between = 0;
    for (int k = 0; k < last_write; k++) begin
      if (grant_kinds[k]) reads_between++;
      if (k > 0 && grant_kinds[k] && grant_kinds[k-1])
        fail($sformatf("read granted twice in a row with a whole write segment held, grant %0d", k
             ));
    end
    if (grant_kinds.size() < 6 || reads_between < 2)
      fail($sformatf(
           "offer order not exercised: %0d grants, %0d reads before the last write segment",
           grant_kinds.size(),
           reads_between
           ));
    $display("order case done at cycle %0d, %0d grants", cycle, grant_kinds.size());
  endtask

  // request segments while a write burst pauses beside waiting reads
  typedef struct {
    bit read;
    int unsigned len;
    bit sop;
    bit eop;
  } grant_log_t;

  bit trickle_watch = 1'b0;
  grant_log_t trickle_grants[$];

  always @(posedge clk) begin
    if (trickle_watch && req_grant && !fsm_cut) begin
      trickle_grants.push_back('{read: req_offer.kind == KIND_READ, len: int'(req_grant_len),
                               sop: req_offer.sop,
                               eop: req_offer.eop_held && req_grant_len == req_offer.held});
    end
  end

  // The first three W beats of a 16-beat write are held with 24 reads queued behind them. The
  // beats held must go out at once, in one segment of the header and three beats, and the reads
  // must not wait for the rest of the burst.
  task automatic run_trickle();
    txn_c w;
    int unsigned first_write, reads_before, pause_reads;
    bit found;
    req_grant_stop = 1'b1;
    w = page_write();
    w.w_gate = 3;
    issue(w);
    for (int k = 0; k < 24; k++) issue(make_txn(1'b0, 6 + k, 1));
    while (w.w_sent < 3 || aw_queue.size() != 0 || ar_queue.size() != 0) @(posedge clk);
    wait_cycles(10);
    trickle_grants.delete();
    trickle_watch  = 1'b1;
    req_grant_stop = 1'b0;

    // the reads and the held beats go out while the burst pauses
    wait_cycles(300);
    found = 1'b0;
    first_write = 0;
    foreach (trickle_grants[k]) begin
      if (!found && !trickle_grants[k].read) begin
        found = 1'b1;
        first_write = k;
      end
    end
    reads_before = found ? first_write : trickle_grants.size();
    pause_reads  = 0;
    foreach (trickle_grants[k]) if (trickle_grants[k].read) pause_reads++;
    if (!found) begin
      fail("held W beats of a paused burst were never granted");
    end else if (trickle_grants[first_write].len != 4 || !trickle_grants[first_write].sop ||
                 trickle_grants[first_write].eop) begin
      fail($sformatf(
           "first write segment of %0d beats, sop %0d eop %0d, expected 4 beats, sop and no eop",
           trickle_grants[first_write].len,
           trickle_grants[first_write].sop,
           trickle_grants[first_write].eop
           ));
    end
    if (reads_before > 1)
      fail($sformatf("%0d reads granted before the held W beats of the paused burst", reads_before
           ));
    if (pause_reads != 24)
      fail($sformatf("%0d of 24 reads granted while the burst paused", pause_reads));

    w.w_gate = 1000;
    wait_quiet();
    trickle_watch = 1'b0;
    $display("trickle case done at cycle %0d, %0d reads before the first write segment", cycle,
             reads_before);
  endtask

  // every receive entry is taken at once while RREADY and BREADY stay high
  bit rate_check = 1'b0;
  int unsigned rate_streak = 0, rate_back_to_back = 0;

  always @(posedge clk) begin
    if (rate_check) begin
      if (rsp_entry_valid && !rsp_entry_ready)
        fail("response entry refused with RREADY and BREADY high");
      if (rsp_entry_valid && rsp_entry_ready) begin
        rate_streak++;
        if (rate_streak > 1) rate_back_to_back++;
      end else begin
        rate_streak = 0;
      end
    end
  end

  task automatic run_rate();
    ready_hold = 1'b1;
    wait_cycles(4);
    rate_check = 1'b1;
    run_random(200);
    rate_check = 1'b0;
    ready_hold = 1'b0;
    if (rate_back_to_back < 100)
      fail($sformatf("only %0d back-to-back response entries", rate_back_to_back));
    $display("rate case done at cycle %0d, %0d back-to-back response entries", cycle,
             rate_back_to_back);
  endtask

  `include "ptd_axi_tb_mgr.svh"
  `include "ptd_axi_tb_fail.svh"

  string phases;

  initial begin
    for (int p = 0; p < page_count; p++) begin
      page_writer[p]  = 0;
      page_readers[p] = 0;
      page_dirty[p]   = 1'b0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phases=%s", phases)) phases = "rdcfr";
    rng_gen = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    rng_drv = 32'h7F4A_7C15 ^ (seed * 32'h85EB_CA6B);
    rng_mem = 32'h1B87_3593 ^ (seed * 32'hC2B2_AE35);
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (4) @(posedge clk);
    fsm_link_up = 1'b1;
    for (int k = 0; k < phases.len(); k++) begin
      case (phases[k])
        "r": run_random(400);
        "s": begin
          grant_rate = 30;
          pop_rate   = 40;
          run_random(200);
          grant_rate = 70;
          pop_rate   = 80;
        end
        "d": run_dma();
        "l": run_limits();
        "h": run_held();
        "c": run_cut();
        "f": run_failed();
        "o": run_order();
        "t": run_rate();
        "w": run_trickle();
        "n": run_fail_training();
        "v": run_fail_fair();
        "e": run_mgr_runs();
        "g": run_mgr_ingress();
        "m": run_mgr_upset();
        "x": run_mgr_ecc(1'b0);
        "y": run_mgr_ecc(1'b1);
        "a": run_mgr_session();
        "p": run_sub_payload();
        "q": run_sub_double();
        default: fail("unknown phase");
      endcase
    end
    $display("issued %0d completed %0d, %0d bytes and %0d responses checked, %0d error completions",
             issued, completed, checked_bytes, checked_resp, checked_fail);
    $display("peak outstanding: subordinate %0d reads %0d writes, manager %0d reads %0d writes",
             peak_sub_reads, peak_sub_writes, peak_mgr_reads, peak_mgr_writes);
    if (checked_bytes == 0 || checked_resp == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
