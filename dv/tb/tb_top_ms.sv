`timescale 1ns / 1ps

module tb_top_ms;
  import tb_pkg::*;

  localparam int Streams = 2;

  logic [1:0] clk;
  logic [1:0] rst_n;
  logic [1:0] apb_psel;
  logic [1:0] apb_penable;
  logic [1:0] apb_pwrite;
  logic [1:0][11:0] apb_paddr;
  logic [1:0][31:0] apb_pwdata;
  logic [1:0][3:0] apb_pstrb;
  logic [1:0][31:0] apb_prdata;
  logic [1:0] apb_pready;
  logic [1:0] apb_pslverr;
  logic [1:0] irq;
  logic [1:0][PhyLanes-1:0] stuck_zero;
  logic [1:0][PhyLanes-1:0] stuck_one;
  logic [1:0][31:0] error_ppm;
  axis_source_cfg_t [1:0][MaxStreams-1:0] source_cfg;
  axis_source_stat_t [1:0][MaxStreams-1:0] source_stat;
  axis_sink_cfg_t [1:0][MaxStreams-1:0] sink_cfg;
  axis_sink_stat_t [1:0][MaxStreams-1:0] sink_stat;
  axi_manager_cfg_t [1:0] manager_cfg;
  axi_manager_stat_t [1:0] manager_stat;
  axi_memory_cfg_t [1:0] memory_cfg;
  logic [1:0][31:0] bench_errors;
  logic [1:0] shared_ready;
  logic [1:0][3:0] link_state;
  logic [1:0] copies_agree;
  int reset_checked[2];
  logic [1:0][7:0] first_offers;

  logic [1:0][PhyLanes-1:0][LaneWidth-1:0] phy_tx_data;
  logic [1:0] phy_tx_valid;
  logic [1:0][PhyLanes-1:0][LaneWidth-1:0] phy_rx_data;
  logic [1:0] phy_rx_valid;
  logic [1:0] sb_tx_clk;
  logic [1:0] sb_tx_data;
  logic [1:0] sb_rx_clk;
  logic [1:0] sb_rx_data;

  // unused stream slots
  for (genvar d = 0; d < 2; d++) begin : g_unused
    for (genvar c = Streams; c < MaxStreams; c++) begin : g_slot
      assign source_stat[d][c] = '0;
      assign sink_stat[d][c]   = '0;
    end
  end

  tb_test #(
      .Streams(Streams),
      .HasAxi (1'b1)
  ) u_test (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .stuck_zero   (stuck_zero),
      .stuck_one    (stuck_one),
      .error_ppm    (error_ppm),
      .source_cfg   (source_cfg),
      .source_stat  (source_stat),
      .sink_cfg     (sink_cfg),
      .sink_stat    (sink_stat),
      .manager_cfg  (manager_cfg),
      .manager_stat (manager_stat),
      .memory_cfg   (memory_cfg),
      .bench_errors (bench_errors),
      .shared_ready (shared_ready),
      .irq          (irq),
      .link_state   (link_state),
      .copies_agree (copies_agree),
      .reset_checked(reset_checked),
      .first_offers (first_offers)
  );

  // lanes, one model per direction
  for (genvar dir = 0; dir < 2; dir++) begin : g_phy
    tb_phy #(
        .Direction(dir)
    ) u_phy (
        .tx_clk    (clk[dir]),
        .tx_data   (phy_tx_data[dir]),
        .tx_valid  (phy_tx_valid[dir]),
        .rx_clk    (clk[1-dir]),
        .rx_data   (phy_rx_data[1-dir]),
        .rx_valid  (phy_rx_valid[1-dir]),
        .stuck_zero(stuck_zero[dir]),
        .stuck_one (stuck_one[dir]),
        .error_ppm (error_ppm[dir]),
        .sb_tx_clk (sb_tx_clk[dir]),
        .sb_tx_data(sb_tx_data[dir]),
        .sb_rx_clk (sb_rx_clk[1-dir]),
        .sb_rx_data(sb_rx_data[1-dir])
    );
  end

  for (genvar d = 0; d < 2; d++) begin : g_die
    logic [Streams-1:0][BeatWidth-1:0] s_tdata;
    logic [Streams-1:0][BeatBytes-1:0] s_tkeep;
    logic [Streams-1:0] s_tlast;
    logic [Streams-1:0] s_tvalid;
    logic [Streams-1:0] s_tready;
    logic [Streams-1:0][BeatWidth-1:0] m_tdata;
    logic [Streams-1:0][BeatBytes-1:0] m_tkeep;
    logic [Streams-1:0] m_tlast;
    logic [Streams-1:0] m_tuser;
    logic [Streams-1:0] m_tvalid;
    logic [Streams-1:0] m_tready;
    int reset_errors;
    int unknown_controls;
    int known_checked;
    int unknown_unqualified;

    logic [IdWidth-1:0] s_awid;
    logic [AddrWidth-1:0] s_awaddr;
    logic [7:0] s_awlen;
    logic [2:0] s_awsize;
    logic [1:0] s_awburst;
    logic s_awlock;
    logic [3:0] s_awcache;
    logic [2:0] s_awprot;
    logic [3:0] s_awqos;
    logic [3:0] s_awregion;
    logic s_awvalid;
    logic s_awready;
    logic [IdWidth-1:0] s_arid;
    logic [AddrWidth-1:0] s_araddr;
    logic [7:0] s_arlen;
    logic [2:0] s_arsize;
    logic [1:0] s_arburst;
    logic s_arlock;
    logic [3:0] s_arcache;
    logic [2:0] s_arprot;
    logic [3:0] s_arqos;
    logic [3:0] s_arregion;
    logic s_arvalid;
    logic s_arready;
    logic [BeatWidth-1:0] s_wdata;
    logic [BeatBytes-1:0] s_wstrb;
    logic s_wlast;
    logic s_wvalid;
    logic s_wready;
    logic [IdWidth-1:0] s_bid;
    logic [1:0] s_bresp;
    logic s_bvalid;
    logic s_bready;
    logic [IdWidth-1:0] s_rid;
    logic [BeatWidth-1:0] s_rdata;
    logic [1:0] s_rresp;
    logic s_rlast;
    logic s_rvalid;
    logic s_rready;
    logic [IdWidth-1:0] m_awid;
    logic [AddrWidth-1:0] m_awaddr;
    logic [7:0] m_awlen;
    logic [2:0] m_awsize;
    logic [1:0] m_awburst;
    logic m_awlock;
    logic [3:0] m_awcache;
    logic [2:0] m_awprot;
    logic [3:0] m_awqos;
    logic [3:0] m_awregion;
    logic m_awvalid;
    logic m_awready;
    logic [IdWidth-1:0] m_arid;
    logic [AddrWidth-1:0] m_araddr;
    logic [7:0] m_arlen;
    logic [2:0] m_arsize;
    logic [1:0] m_arburst;
    logic m_arlock;
    logic [3:0] m_arcache;
    logic [2:0] m_arprot;
    logic [3:0] m_arqos;
    logic [3:0] m_arregion;
    logic m_arvalid;
    logic m_arready;
    logic [BeatWidth-1:0] m_wdata;
    logic [BeatBytes-1:0] m_wstrb;
    logic m_wlast;
    logic m_wvalid;
    logic m_wready;
    logic [IdWidth-1:0] m_bid;
    logic [1:0] m_bresp;
    logic m_bvalid;
    logic m_bready;
    logic [IdWidth-1:0] m_rid;
    logic [BeatWidth-1:0] m_rdata;
    logic [1:0] m_rresp;
    logic m_rlast;
    logic m_rvalid;
    logic m_rready;
    int memory_errors;

    assign bench_errors[d] = 32'(reset_errors + memory_errors);


    ptd_top_ms u_dut (
        .clk           (clk[d]),
        .rst_n         (rst_n[d]),
        .phy_tx_data   (phy_tx_data[d]),
        .phy_tx_valid  (phy_tx_valid[d]),
        .sb_tx_clk     (sb_tx_clk[d]),
        .sb_tx_data    (sb_tx_data[d]),
        .phy_rx_data   (phy_rx_data[d]),
        .phy_rx_valid  (phy_rx_valid[d]),
        .sb_rx_clk     (sb_rx_clk[d]),
        .sb_rx_data    (sb_rx_data[d]),
        .apb_psel      (apb_psel[d]),
        .apb_penable   (apb_penable[d]),
        .apb_pwrite    (apb_pwrite[d]),
        .apb_paddr     (apb_paddr[d]),
        .apb_pwdata    (apb_pwdata[d]),
        .apb_pstrb     (apb_pstrb[d]),
        .apb_prdata    (apb_prdata[d]),
        .apb_pready    (apb_pready[d]),
        .apb_pslverr   (apb_pslverr[d]),
        .irq           (irq[d]),
        .s_axi_awid    (s_awid),
        .s_axi_awaddr  (s_awaddr),
        .s_axi_awlen   (s_awlen),
        .s_axi_awsize  (s_awsize),
        .s_axi_awburst (s_awburst),
        .s_axi_awlock  (s_awlock),
        .s_axi_awcache (s_awcache),
        .s_axi_awprot  (s_awprot),
        .s_axi_awqos   (s_awqos),
        .s_axi_awregion(s_awregion),
        .s_axi_awvalid (s_awvalid),
        .s_axi_awready (s_awready),
        .s_axi_wdata   (s_wdata),
        .s_axi_wstrb   (s_wstrb),
        .s_axi_wlast   (s_wlast),
        .s_axi_wvalid  (s_wvalid),
        .s_axi_wready  (s_wready),
        .s_axi_bid     (s_bid),
        .s_axi_bresp   (s_bresp),
        .s_axi_bvalid  (s_bvalid),
        .s_axi_bready  (s_bready),
        .s_axi_arid    (s_arid),
        .s_axi_araddr  (s_araddr),
        .s_axi_arlen   (s_arlen),
        .s_axi_arsize  (s_arsize),
        .s_axi_arburst (s_arburst),
        .s_axi_arlock  (s_arlock),
        .s_axi_arcache (s_arcache),
        .s_axi_arprot  (s_arprot),
        .s_axi_arqos   (s_arqos),
        .s_axi_arregion(s_arregion),
        .s_axi_arvalid (s_arvalid),
        .s_axi_arready (s_arready),
        .s_axi_rid     (s_rid),
        .s_axi_rdata   (s_rdata),
        .s_axi_rresp   (s_rresp),
        .s_axi_rlast   (s_rlast),
        .s_axi_rvalid  (s_rvalid),
        .s_axi_rready  (s_rready),
        .m_axi_awid    (m_awid),
        .m_axi_awaddr  (m_awaddr),
        .m_axi_awlen   (m_awlen),
        .m_axi_awsize  (m_awsize),
        .m_axi_awburst (m_awburst),
        .m_axi_awlock  (m_awlock),
        .m_axi_awcache (m_awcache),
        .m_axi_awprot  (m_awprot),
        .m_axi_awqos   (m_awqos),
        .m_axi_awregion(m_awregion),
        .m_axi_awvalid (m_awvalid),
        .m_axi_awready (m_awready),
        .m_axi_wdata   (m_wdata),
        .m_axi_wstrb   (m_wstrb),
        .m_axi_wlast   (m_wlast),
        .m_axi_wvalid  (m_wvalid),
        .m_axi_wready  (m_wready),
        .m_axi_bid     (m_bid),
        .m_axi_bresp   (m_bresp),
        .m_axi_bvalid  (m_bvalid),
        .m_axi_bready  (m_bready),
        .m_axi_arid    (m_arid),
        .m_axi_araddr  (m_araddr),
        .m_axi_arlen   (m_arlen),
        .m_axi_arsize  (m_arsize),
        .m_axi_arburst (m_arburst),
        .m_axi_arlock  (m_arlock),
        .m_axi_arcache (m_arcache),
        .m_axi_arprot  (m_arprot),
        .m_axi_arqos   (m_arqos),
        .m_axi_arregion(m_arregion),
        .m_axi_arvalid (m_arvalid),
        .m_axi_arready (m_arready),
        .m_axi_rid     (m_rid),
        .m_axi_rdata   (m_rdata),
        .m_axi_rresp   (m_rresp),
        .m_axi_rlast   (m_rlast),
        .m_axi_rvalid  (m_rvalid),
        .m_axi_rready  (m_rready),
        .s_axis0_tdata (s_tdata[0]),
        .s_axis0_tkeep (s_tkeep[0]),
        .s_axis0_tlast (s_tlast[0]),
        .s_axis0_tvalid(s_tvalid[0]),
        .s_axis0_tready(s_tready[0]),
        .s_axis1_tdata (s_tdata[1]),
        .s_axis1_tkeep (s_tkeep[1]),
        .s_axis1_tlast (s_tlast[1]),
        .s_axis1_tvalid(s_tvalid[1]),
        .s_axis1_tready(s_tready[1]),
        .m_axis0_tdata (m_tdata[0]),
        .m_axis0_tkeep (m_tkeep[0]),
        .m_axis0_tlast (m_tlast[0]),
        .m_axis0_tuser (m_tuser[0]),
        .m_axis0_tvalid(m_tvalid[0]),
        .m_axis0_tready(m_tready[0]),
        .m_axis1_tdata (m_tdata[1]),
        .m_axis1_tkeep (m_tkeep[1]),
        .m_axis1_tlast (m_tlast[1]),
        .m_axis1_tuser (m_tuser[1]),
        .m_axis1_tvalid(m_tvalid[1]),
        .m_axis1_tready(m_tready[1])
    );

    tb_axi_manager #(
        .Die(d)
    ) u_manager (
        .clk     (clk[d]),
        .rst_n   (rst_n[d]),
        .cfg     (manager_cfg[d]),
        .stat    (manager_stat[d]),
        .awid    (s_awid),
        .awaddr  (s_awaddr),
        .awlen   (s_awlen),
        .awsize  (s_awsize),
        .awburst (s_awburst),
        .awlock  (s_awlock),
        .awcache (s_awcache),
        .awprot  (s_awprot),
        .awqos   (s_awqos),
        .awregion(s_awregion),
        .awvalid (s_awvalid),
        .awready (s_awready),
        .wdata   (s_wdata),
        .wstrb   (s_wstrb),
        .wlast   (s_wlast),
        .wvalid  (s_wvalid),
        .wready  (s_wready),
        .bid     (s_bid),
        .bresp   (s_bresp),
        .bvalid  (s_bvalid),
        .bready  (s_bready),
        .arid    (s_arid),
        .araddr  (s_araddr),
        .arlen   (s_arlen),
        .arsize  (s_arsize),
        .arburst (s_arburst),
        .arlock  (s_arlock),
        .arcache (s_arcache),
        .arprot  (s_arprot),
        .arqos   (s_arqos),
        .arregion(s_arregion),
        .arvalid (s_arvalid),
        .arready (s_arready),
        .rid     (s_rid),
        .rdata   (s_rdata),
        .rresp   (s_rresp),
        .rlast   (s_rlast),
        .rvalid  (s_rvalid),
        .rready  (s_rready)
    );

    tb_axi_memory #(
        .Die(d)
    ) u_memory (
        .clk     (clk[d]),
        .rst_n   (rst_n[d]),
        .cfg     (memory_cfg[d]),
        .errors  (memory_errors),
        .awid    (m_awid),
        .awaddr  (m_awaddr),
        .awlen   (m_awlen),
        .awsize  (m_awsize),
        .awburst (m_awburst),
        .awlock  (m_awlock),
        .awcache (m_awcache),
        .awprot  (m_awprot),
        .awqos   (m_awqos),
        .awregion(m_awregion),
        .awvalid (m_awvalid),
        .awready (m_awready),
        .wdata   (m_wdata),
        .wstrb   (m_wstrb),
        .wlast   (m_wlast),
        .wvalid  (m_wvalid),
        .wready  (m_wready),
        .bid     (m_bid),
        .bresp   (m_bresp),
        .bvalid  (m_bvalid),
        .bready  (m_bready),
        .arid    (m_arid),
        .araddr  (m_araddr),
        .arlen   (m_arlen),
        .arsize  (m_arsize),
        .arburst (m_arburst),
        .arlock  (m_arlock),
        .arcache (m_arcache),
        .arprot  (m_arprot),
        .arqos   (m_arqos),
        .arregion(m_arregion),
        .arvalid (m_arvalid),
        .arready (m_arready),
        .rid     (m_rid),
        .rdata   (m_rdata),
        .rresp   (m_rresp),
        .rlast   (m_rlast),
        .rvalid  (m_rvalid),
        .rready  (m_rready)
    );

    for (genvar c = 0; c < Streams; c++) begin : g_stream
      tb_axis_source #(
          .Die    (d),
          .Channel(c)
      ) u_source (
          .clk   (clk[d]),
          .rst_n (rst_n[d]),
          .cfg   (source_cfg[d][c]),
          .stat  (source_stat[d][c]),
          .tdata (s_tdata[c]),
          .tkeep (s_tkeep[c]),
          .tlast (s_tlast[c]),
          .tvalid(s_tvalid[c]),
          .tready(s_tready[c])
      );

      tb_axis_sink #(
          .Die    (d),
          .Channel(c)
      ) u_sink (
          .clk   (clk[d]),
          .rst_n (rst_n[d]),
          .cfg   (sink_cfg[d][c]),
          .shared_ready(shared_ready[d]),
          .stat  (sink_stat[d][c]),
          .tdata (m_tdata[c]),
          .tkeep (m_tkeep[c]),
          .tlast (m_tlast[c]),
          .tuser (m_tuser[c]),
          .tvalid(m_tvalid[c]),
          .tready(m_tready[c])
      );
    end

    tb_reset_check #(
        .Die(d),
        .Width(2 * Streams + 15),
        .OfferWidth(8)
    ) u_reset_check (
        .clk(clk[d]),
        .rst_n(rst_n[d]),
        .outputs({
          s_tready,
          m_tvalid,
          apb_pready[d],
          phy_tx_valid[d],
          sb_tx_clk[d],
          sb_tx_data[d],
          irq[d],
          s_awready,
          s_wready,
          s_arready,
          s_bvalid,
          s_rvalid,
          m_awvalid,
          m_wvalid,
          m_arvalid,
          m_bready,
          m_rready
        }),
        .offers({3'b111, s_tvalid, s_awvalid, s_wvalid, s_arvalid}),
        .errors(reset_errors),
        .checked(reset_checked[d]),
        .first_offers(first_offers[d])
    );

    tb_known_check #(
        .Die(d),
        .Width(2 * Streams + 12),
        .QualifiedWidth(Streams + 3)
    ) u_known_check (
        .clk(clk[d]),
        .rst_n(rst_n[d]),
        .controls({
          s_tready,
          m_tvalid,
          apb_pready[d],
          phy_tx_valid[d],
          irq[d],
          s_awready,
          s_wready,
          s_arready,
          s_bvalid,
          s_rvalid,
          m_awvalid,
          m_wvalid,
          m_arvalid,
          m_bready,
          m_rready
        }),
        .qualified({m_tlast, s_rlast, m_wlast, apb_pslverr[d]}),
        .qualifiers({m_tvalid, s_rvalid, m_wvalid, apb_pready[d]}),
        .unknown(unknown_controls),
        .checked(known_checked),
        .unqualified_unknown(unknown_unqualified)
    );
  end

  tb_upset_ms u_upset (
      .clk         (clk),
      .link_state  (link_state),
      .copies_agree(copies_agree)
  );

endmodule
