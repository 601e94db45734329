`timescale 1ns / 1ps

module tb_top_s4;
  import tb_pkg::*;

  localparam int Streams = 4;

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

  tb_test #(
      .Streams(Streams),
      .HasAxi (1'b0)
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

  assign manager_stat = '0;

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

    assign bench_errors[d] = 32'(reset_errors);


    ptd_top_s4 u_dut (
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
        .s_axis2_tdata (s_tdata[2]),
        .s_axis2_tkeep (s_tkeep[2]),
        .s_axis2_tlast (s_tlast[2]),
        .s_axis2_tvalid(s_tvalid[2]),
        .s_axis2_tready(s_tready[2]),
        .s_axis3_tdata (s_tdata[3]),
        .s_axis3_tkeep (s_tkeep[3]),
        .s_axis3_tlast (s_tlast[3]),
        .s_axis3_tvalid(s_tvalid[3]),
        .s_axis3_tready(s_tready[3]),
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
        .m_axis1_tready(m_tready[1]),
        .m_axis2_tdata (m_tdata[2]),
        .m_axis2_tkeep (m_tkeep[2]),
        .m_axis2_tlast (m_tlast[2]),
        .m_axis2_tuser (m_tuser[2]),
        .m_axis2_tvalid(m_tvalid[2]),
        .m_axis2_tready(m_tready[2]),
        .m_axis3_tdata (m_tdata[3]),
        .m_axis3_tkeep (m_tkeep[3]),
        .m_axis3_tlast (m_tlast[3]),
        .m_axis3_tuser (m_tuser[3]),
        .m_axis3_tvalid(m_tvalid[3]),
        .m_axis3_tready(m_tready[3])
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
        .Width(2 * Streams + 5),
        .OfferWidth(8)
    ) u_reset_check (
        .clk(clk[d]),
        .rst_n(rst_n[d]),
        .outputs({
          s_tready, m_tvalid, apb_pready[d], phy_tx_valid[d], sb_tx_clk[d], sb_tx_data[d], irq[d]
        }),
        .offers({4'b1111, s_tvalid}),
        .errors(reset_errors),
        .checked(reset_checked[d]),
        .first_offers(first_offers[d])
    );

    tb_known_check #(
        .Die(d),
        .Width(2 * Streams + 3),
        .QualifiedWidth(Streams + 1)
    ) u_known_check (
        .clk(clk[d]),
        .rst_n(rst_n[d]),
        .controls({s_tready, m_tvalid, apb_pready[d], phy_tx_valid[d], irq[d]}),
        .qualified({m_tlast, apb_pslverr[d]}),
        .qualifiers({m_tvalid, apb_pready[d]}),
        .unknown(unknown_controls),
        .checked(known_checked),
        .unqualified_unknown(unknown_unqualified)
    );
  end

  tb_upset_s4 u_upset (
      .clk         (clk),
      .link_state  (link_state),
      .copies_agree(copies_agree)
  );

endmodule
