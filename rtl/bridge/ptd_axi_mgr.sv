module ptd_axi_mgr
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // axi manager port
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic [3:0] m_axi_awregion,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic [3:0] m_axi_arregion,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    // outgoing channel port (responses)
    output txc_offer_t br_ta_offer,
    output txc_beat_t br_pk_beat,
    input logic ta_br_grant,
    input logic [SEG_LEN_W-1:0] ta_br_grant_len,
    input logic pk_br_pop,
    // incoming receive buffer (requests)
    input rx_entry_t vb_br_entry,
    input logic vb_br_valid,
    output logic br_vb_ready,
    // control
    input logic fsm_cut,
    // verilator lint_off UNUSEDSIGNAL
    input logic fsm_link_up,  // requests arrive only while the link is up
    input logic fsm_failed,
    // verilator lint_on UNUSEDSIGNAL
    output logic br_reg_mismatch
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned IN_IDX_W = $clog2(IN_DEPTH);
  localparam int unsigned TRACK_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned BURST_W = 9;
  localparam int unsigned RSP_DEPTH = INGRESS_DEPTH;
  localparam int unsigned RSP_USED_W = $clog2(RSP_DEPTH + 1);

  // request ingress
  rx_entry_t in_mem_q[IN_DEPTH];
  logic [IN_IDX_W:0] in_wr_q, in_rd_q, in_used_next;
  logic in_push, in_pop, in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // stream fields and reserved bits do not apply
  rx_entry_t in_head;
  mm_hdr_t in_hdr;
  flag_qword_t in_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  // write packet toward the fabric
  logic w_open_q, filler_q;
  logic [BURST_W-1:0] w_left_q;

  // outstanding and orphaned transactions
  logic [TRACK_W-1:0] read_count_q[IDS], read_orphan_q[IDS];
  logic [TRACK_W-1:0] write_count_q[IDS], write_orphan_q[IDS];
  logic [TRACK_W-1:0] ar_count_next, r_count_next, r_orphan_next;
  logic [TRACK_W-1:0] aw_count_next, b_count_next, b_orphan_next;
  logic [TRACK_W-1:0] read_total_q, write_total_q, write_orphan_total_q;
  logic [TRACK_W-1:0] read_total_next, write_total_next, write_orphan_total_next;

  logic hold, ar_free, aw_free, w_free;
  logic ar_load, aw_load, w_load, fill_load;
  logic r_take, b_take, r_orphan, b_orphan, r_done;
  logic rsp_select_r_q;
  logic [RSP_USED_W-1:0] rsp_used_next;

  assign in_valid = in_wr_q != in_rd_q;
  assign in_head  = in_mem_q[in_rd_q[IN_IDX_W-1:0]];
  assign in_hdr   = mm_hdr_t'(in_head.data);
  assign in_flag  = flag_qword_t'(in_head.flag);
  assign in_push  = vb_br_valid && br_vb_ready && !fsm_cut;

  always_comb begin
    in_used_next = in_wr_q - in_rd_q;
    if (in_push) in_used_next = in_used_next + 1'b1;
    if (in_pop) in_used_next = in_used_next - 1'b1;
    if (fsm_cut) in_used_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_q <= '0;
      in_rd_q <= '0;
      br_vb_ready <= 1'b0;
    end else begin
      br_vb_ready <= in_used_next < (IN_IDX_W + 1)'(IN_DEPTH);
      if (fsm_cut) begin
        in_wr_q <= '0;
        in_rd_q <= '0;
      end else begin
        if (in_push) in_wr_q <= in_wr_q + 1'b1;
        if (in_pop) in_rd_q <= in_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IN_DEPTH; i++) in_mem_q[i] <= '0;
    end else if (in_push) begin
      in_mem_q[in_wr_q[IN_IDX_W-1:0]] <= vb_br_entry;
    end
  end

  // dispatch by kind, new requests wait for every orphaned write
  assign hold = fsm_cut || filler_q || write_orphan_total_q != '0;
  assign ar_free = !m_axi_arvalid || m_axi_arready;
  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign w_free = !m_axi_wvalid || m_axi_wready;

  assign ar_load = in_valid && !hold && in_head.kind == KIND_READ && ar_free &&
      read_total_q < TRACK_W'(AXI_OUTSTANDING);
  assign aw_load = in_valid && !hold && in_head.kind == KIND_WRITE && in_head.sop && !w_open_q &&
      aw_free && write_total_q < TRACK_W'(AXI_OUTSTANDING);
  assign w_load = in_valid && !hold && in_head.kind == KIND_WRITE && !in_head.sop && w_open_q &&
      w_free;
  assign fill_load = filler_q && w_free;
  assign in_pop = ar_load || aw_load || w_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen <= '0;
      m_axi_arsize <= '0;
      m_axi_arburst <= '0;
      m_axi_arlock <= 1'b0;
      m_axi_arcache <= '0;
      m_axi_arprot <= '0;
      m_axi_arqos <= '0;
      m_axi_arregion <= '0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
      m_axi_arid <= in_head.id;
      m_axi_araddr <= in_hdr.addr;
      m_axi_arlen <= in_hdr.len;
      m_axi_arsize <= in_hdr.size;
      m_axi_arburst <= in_hdr.burst;
      m_axi_arlock <= in_hdr.lock;
      m_axi_arcache <= in_hdr.cache;
      m_axi_arprot <= in_hdr.prot;
      m_axi_arqos <= in_hdr.qos;
      m_axi_arregion <= in_hdr.region;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awid <= '0;
      m_axi_awaddr <= '0;
      m_axi_awlen <= '0;
      m_axi_awsize <= '0;
      m_axi_awburst <= '0;
      m_axi_awlock <= 1'b0;
      m_axi_awcache <= '0;
      m_axi_awprot <= '0;
      m_axi_awqos <= '0;
      m_axi_awregion <= '0;
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awid <= in_head.id;
      m_axi_awaddr <= in_hdr.addr;
      m_axi_awlen <= in_hdr.len;
      m_axi_awsize <= in_hdr.size;
      m_axi_awburst <= in_hdr.burst;
      m_axi_awlock <= in_hdr.lock;
      m_axi_awcache <= in_hdr.cache;
      m_axi_awprot <= in_hdr.prot;
      m_axi_awqos <= in_hdr.qos;
      m_axi_awregion <= in_hdr.region;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  // write data, zero-strobe beats finish a burst cut short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wdata  <= '0;
      m_axi_wstrb  <= '0;
      m_axi_wlast  <= 1'b0;
    end else if (fill_load) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wdata  <= '0;
      m_axi_wstrb  <= '0;
      m_axi_wlast  <= w_left_q == BURST_W'(1);
    end else if (w_load) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wdata  <= in_head.data;
      m_axi_wstrb  <= in_flag.strb;
      m_axi_wlast  <= w_left_q == BURST_W'(1);
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_open_q <= 1'b0;
      w_left_q <= '0;
      filler_q <= 1'b0;
    end else begin
      if (aw_load) begin
        w_open_q <= 1'b1;
        w_left_q <= BURST_W'(in_hdr.len) + 1'b1;
      end else if (w_load || fill_load) begin
        w_open_q <= w_left_q != BURST_W'(1);
        w_left_q <= w_left_q - 1'b1;
      end
      if (fill_load && w_left_q == BURST_W'(1)) begin
        filler_q <= 1'b0;
      end else if (fsm_cut && (w_open_q || aw_load)) begin
        filler_q <= 1'b1;
      end
    end
  end

  // fabric responses, one channel per cycle
  assign r_take   = m_axi_rvalid && m_axi_rready;
  assign b_take   = m_axi_bvalid && m_axi_bready;
  assign r_orphan = read_orphan_q[m_axi_rid] != '0;
  assign b_orphan = write_orphan_q[m_axi_bid] != '0;
  assign r_done   = r_take && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_select_r_q <= 1'b1;
      m_axi_rready   <= 1'b0;
      m_axi_bready   <= 1'b0;
    end else begin
      if (rsp_select_r_q) begin
        if ((r_take || !m_axi_rvalid) && m_axi_bvalid) rsp_select_r_q <= 1'b0;
      end else begin
        if ((b_take || !m_axi_bvalid) && m_axi_rvalid) rsp_select_r_q <= 1'b1;
      end
      m_axi_rready <= 1'b0;
      m_axi_bready <= 1'b0;
      if (rsp_used_next < RSP_USED_W'(RSP_DEPTH)) begin
        if (rsp_select_r_q) begin
          m_axi_rready <= !((r_take || !m_axi_rvalid) && m_axi_bvalid);
          m_axi_bready <= (r_take || !m_axi_rvalid) && m_axi_bvalid;
        end else begin
          m_axi_bready <= !((b_take || !m_axi_bvalid) && m_axi_rvalid);
          m_axi_rready <= (b_take || !m_axi_bvalid) && m_axi_rvalid;
        end
      end
    end
  end

  ptd_axi_mgr_rsp #(
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     ((r_take && !r_orphan) || (b_take && !b_orphan)),
      .push_b         (b_take),
      .push_id        (b_take ? m_axi_bid : m_axi_rid),
      .push_data      (m_axi_rdata),
      .push_resp      (b_take ? m_axi_bresp : m_axi_rresp),
      .push_last      (m_axi_rlast),
      .used_next      (rsp_used_next),
      .br_ta_offer    (br_ta_offer),
      .br_pk_beat     (br_pk_beat),
      .ta_br_grant    (ta_br_grant),
      .ta_br_grant_len(ta_br_grant_len),
      .pk_br_pop      (pk_br_pop),
      .fsm_cut        (fsm_cut)
  );

  // outstanding counts per id, no request is loaded in the cut cycle
  always_comb begin
    read_total_next = read_total_q + TRACK_W'(ar_load) - TRACK_W'(r_done);
    write_total_next = write_total_q + TRACK_W'(aw_load) - TRACK_W'(b_take);
    write_orphan_total_next = write_orphan_total_q - TRACK_W'(b_take && b_orphan);
    if (fsm_cut) write_orphan_total_next = write_total_next;
    ar_count_next = read_count_q[in_head.id] + 1'b1 - TRACK_W'(r_done && in_head.id == m_axi_rid);
    r_count_next  = read_count_q[m_axi_rid] - 1'b1 + TRACK_W'(ar_load && in_head.id == m_axi_rid);
    r_orphan_next = read_orphan_q[m_axi_rid] - TRACK_W'(r_orphan);
    if (fsm_cut) r_orphan_next = r_count_next;
    aw_count_next = write_count_q[in_head.id] + 1'b1 - TRACK_W'(b_take && in_head.id == m_axi_bid);
    b_count_next  = write_count_q[m_axi_bid] - 1'b1 + TRACK_W'(aw_load && in_head.id == m_axi_bid);
    b_orphan_next = write_orphan_q[m_axi_bid] - TRACK_W'(b_orphan);
    if (fsm_cut) b_orphan_next = b_count_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_total_q <= '0;
      write_total_q <= '0;
      write_orphan_total_q <= '0;
      for (int i = 0; i < IDS; i++) begin
        read_count_q[i]   <= '0;
        write_count_q[i]  <= '0;
        read_orphan_q[i]  <= '0;
        write_orphan_q[i] <= '0;
      end
    end else begin
      read_total_q <= read_total_next;
      write_total_q <= write_total_next;
      write_orphan_total_q <= write_orphan_total_next;
      if (fsm_cut) begin
        for (int i = 0; i < IDS; i++) begin
          read_orphan_q[i]  <= read_count_q[i];
          write_orphan_q[i] <= write_count_q[i];
        end
      end
      if (r_done) begin
        read_count_q[m_axi_rid]  <= r_count_next;
        read_orphan_q[m_axi_rid] <= r_orphan_next;
      end
      if (ar_load) read_count_q[in_head.id] <= ar_count_next;
      if (b_take) begin
        write_count_q[m_axi_bid]  <= b_count_next;
        write_orphan_q[m_axi_bid] <= b_orphan_next;
      end
      if (aw_load) write_count_q[in_head.id] <= aw_count_next;
    end
  end

  assign br_reg_mismatch = 1'b0;

endmodule
