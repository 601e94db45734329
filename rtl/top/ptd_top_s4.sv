module ptd_top_s4 (
    // clock, reset, phy, sideband, apb, interrupt
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    output logic [   ptd_pkg::PHY_LANES-1:0][ptd_pkg::LANE_W-1:0] phy_tx_data,
    output logic                                                  phy_tx_valid,
    output logic                                                  sb_tx_clk,
    output logic                                                  sb_tx_data,
    input  logic [   ptd_pkg::PHY_LANES-1:0][ptd_pkg::LANE_W-1:0] phy_rx_data,
    input  logic                                                  phy_rx_valid,
    input  logic                                                  sb_rx_clk,
    input  logic                                                  sb_rx_data,
    input  logic                                                  apb_psel,
    input  logic                                                  apb_penable,
    input  logic                                                  apb_pwrite,
    input  logic [  ptd_pkg::APB_ADDR_W-1:0]                      apb_paddr,
    input  logic [  ptd_pkg::APB_DATA_W-1:0]                      apb_pwdata,
    input  logic [ptd_pkg::APB_DATA_W/8-1:0]                      apb_pstrb,
    output logic [  ptd_pkg::APB_DATA_W-1:0]                      apb_prdata,
    output logic                                                  apb_pready,
    output logic                                                  apb_pslverr,
    output logic                                                  irq,
    // stream inputs
    input  logic [      ptd_pkg::BEAT_W-1:0]                      s_axis0_tdata,
    input  logic [  ptd_pkg::BEAT_BYTES-1:0]                      s_axis0_tkeep,
    input  logic                                                  s_axis0_tlast,
    input  logic                                                  s_axis0_tvalid,
    output logic                                                  s_axis0_tready,
    input  logic [      ptd_pkg::BEAT_W-1:0]                      s_axis1_tdata,
    input  logic [  ptd_pkg::BEAT_BYTES-1:0]                      s_axis1_tkeep,
    input  logic                                                  s_axis1_tlast,
    input  logic                                                  s_axis1_tvalid,
    output logic                                                  s_axis1_tready,
    input  logic [      ptd_pkg::BEAT_W-1:0]                      s_axis2_tdata,
    input  logic [  ptd_pkg::BEAT_BYTES-1:0]                      s_axis2_tkeep,
    input  logic                                                  s_axis2_tlast,
    input  logic                                                  s_axis2_tvalid,
    output logic                                                  s_axis2_tready,
    input  logic [      ptd_pkg::BEAT_W-1:0]                      s_axis3_tdata,
    input  logic [  ptd_pkg::BEAT_BYTES-1:0]                      s_axis3_tkeep,
    input  logic                                                  s_axis3_tlast,
    input  logic                                                  s_axis3_tvalid,
    output logic                                                  s_axis3_tready,
    // stream outputs
    output logic [      ptd_pkg::BEAT_W-1:0]                      m_axis0_tdata,
    output logic [  ptd_pkg::BEAT_BYTES-1:0]                      m_axis0_tkeep,
    output logic                                                  m_axis0_tlast,
    output logic                                                  m_axis0_tuser,
    output logic                                                  m_axis0_tvalid,
    input  logic                                                  m_axis0_tready,
    output logic [      ptd_pkg::BEAT_W-1:0]                      m_axis1_tdata,
    output logic [  ptd_pkg::BEAT_BYTES-1:0]                      m_axis1_tkeep,
    output logic                                                  m_axis1_tlast,
    output logic                                                  m_axis1_tuser,
    output logic                                                  m_axis1_tvalid,
    input  logic                                                  m_axis1_tready,
    output logic [      ptd_pkg::BEAT_W-1:0]                      m_axis2_tdata,
    output logic [  ptd_pkg::BEAT_BYTES-1:0]                      m_axis2_tkeep,
    output logic                                                  m_axis2_tlast,
    output logic                                                  m_axis2_tuser,
    output logic                                                  m_axis2_tvalid,
    input  logic                                                  m_axis2_tready,
    output logic [      ptd_pkg::BEAT_W-1:0]                      m_axis3_tdata,
    output logic [  ptd_pkg::BEAT_BYTES-1:0]                      m_axis3_tkeep,
    output logic                                                  m_axis3_tlast,
    output logic                                                  m_axis3_tuser,
    output logic                                                  m_axis3_tvalid,
    input  logic                                                  m_axis3_tready
);

  localparam int unsigned STREAMS = 4;
  localparam int unsigned BRIDGES = 2 * STREAMS;

  ptd_pkg::rst_tree_t                                                rst_tree_n;
  logic                [ptd_pkg::NUM_VC-1:0]                         stream_loss;
  logic                                                              reset_mismatch;
  logic                [        BRIDGES-1:0]                         bridge_mismatch;
  ptd_pkg::txc_offer_t [ptd_pkg::NUM_VC-1:0]                         br_ta_offer;
  ptd_pkg::txc_beat_t  [ptd_pkg::NUM_VC-1:0]                         br_pk_beat;
  logic                [ptd_pkg::NUM_VC-1:0]                         ta_br_grant;
  logic                [ptd_pkg::NUM_VC-1:0][ptd_pkg::SEG_LEN_W-1:0] ta_br_grant_len;
  logic                [ptd_pkg::NUM_VC-1:0]                         pk_br_pop;
  ptd_pkg::rx_entry_t  [ptd_pkg::NUM_VC-1:0]                         vb_br_entry;
  logic                [ptd_pkg::NUM_VC-1:0]                         vb_br_valid;
  logic                [ptd_pkg::NUM_VC-1:0]                         br_vb_ready;
  logic                                                              fsm_cut;
  logic                                                              fsm_link_up;
  logic                                                              fsm_failed;
  logic                [        STREAMS-1:0]                         keep_error;
  logic                [        BRIDGES-1:0]                         bridge_corrected;
  logic                [        BRIDGES-1:0]                         bridge_uncorrectable;
  logic                [        BRIDGES-1:0]                         bridge_loss;

  // the stream receive bridges end an aborted packet at the abort marker and need no restart
  // verilator lint_off UNUSEDSIGNAL
  logic                                                              fsm_rx_restart;
  // verilator lint_on UNUSEDSIGNAL

  ptd_reset_sync u_reset_sync (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_tree_n     (rst_tree_n),
      .rs_reg_mismatch(reset_mismatch)
  );

  ptd_link_core #(
      .BUILD_S4(1'b1)
  ) u_link_core (
      .clk                 (clk),
      .rst_n               (rst_tree_n),
      .phy_tx_data         (phy_tx_data),
      .phy_tx_valid        (phy_tx_valid),
      .sb_tx_clk           (sb_tx_clk),
      .sb_tx_data          (sb_tx_data),
      .phy_rx_data         (phy_rx_data),
      .phy_rx_valid        (phy_rx_valid),
      .sb_rx_clk           (sb_rx_clk),
      .sb_rx_data          (sb_rx_data),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .br_ta_offer         (br_ta_offer),
      .br_pk_beat          (br_pk_beat),
      .ta_br_grant         (ta_br_grant),
      .ta_br_grant_len     (ta_br_grant_len),
      .pk_br_pop           (pk_br_pop),
      .vb_br_entry         (vb_br_entry),
      .vb_br_valid         (vb_br_valid),
      .br_vb_ready         (br_vb_ready),
      .fsm_cut             (fsm_cut),
      .fsm_rx_restart      (fsm_rx_restart),
      .fsm_link_up         (fsm_link_up),
      .fsm_failed          (fsm_failed),
      .br_reg_keep_error   (|keep_error),
      .br_reg_corrected    ((2 * ptd_pkg::NUM_VC)'(bridge_corrected)),
      .br_reg_uncorrectable((2 * ptd_pkg::NUM_VC)'(bridge_uncorrectable)),
      .br_reg_mismatch     (reset_mismatch || (|bridge_mismatch)),
      .br_reg_loss         (stream_loss),
      .br_fsm_loss         (|bridge_loss)
  );

  // stream receive bridges only correct, their losses go by channel
  assign bridge_uncorrectable[1] = 1'b0;
  assign bridge_loss[1] = 1'b0;
  assign bridge_uncorrectable[3] = 1'b0;
  assign bridge_loss[3] = 1'b0;
  assign bridge_uncorrectable[5] = 1'b0;
  assign bridge_loss[5] = 1'b0;
  assign bridge_uncorrectable[7] = 1'b0;
  assign bridge_loss[7] = 1'b0;

  ptd_axis_tx u_axis_tx0 (
      .clk                 (clk),
      .rst_n               (rst_tree_n),
      .s_axis_tdata        (s_axis0_tdata),
      .s_axis_tkeep        (s_axis0_tkeep),
      .s_axis_tlast        (s_axis0_tlast),
      .s_axis_tvalid       (s_axis0_tvalid),
      .s_axis_tready       (s_axis0_tready),
      .br_ta_offer         (br_ta_offer[0]),
      .br_pk_beat          (br_pk_beat[0]),
      .ta_br_grant         (ta_br_grant[0]),
      .ta_br_grant_len     (ta_br_grant_len[0]),
      .pk_br_pop           (pk_br_pop[0]),
      .fsm_cut             (fsm_cut),
      .fsm_failed          (fsm_failed),
      .br_reg_keep_error   (keep_error[0]),
      .br_reg_corrected    (bridge_corrected[0]),
      .br_reg_uncorrectable(bridge_uncorrectable[0]),
      .br_fsm_loss         (bridge_loss[0]),
      .br_reg_mismatch     (bridge_mismatch[0])
  );

  ptd_axis_rx u_axis_rx0 (
      .clk             (clk),
      .rst_n           (rst_tree_n),
      .vb_br_entry     (vb_br_entry[0]),
      .vb_br_valid     (vb_br_valid[0]),
      .br_vb_ready     (br_vb_ready[0]),
      .m_axis_tdata    (m_axis0_tdata),
      .m_axis_tkeep    (m_axis0_tkeep),
      .m_axis_tlast    (m_axis0_tlast),
      .m_axis_tuser    (m_axis0_tuser),
      .m_axis_tvalid   (m_axis0_tvalid),
      .m_axis_tready   (m_axis0_tready),
      .br_reg_corrected(bridge_corrected[1]),
      .br_reg_mismatch (bridge_mismatch[1]),
      .br_reg_loss     (stream_loss[0])
  );

  ptd_axis_tx u_axis_tx1 (
      .clk                 (clk),
      .rst_n               (rst_tree_n),
      .s_axis_tdata        (s_axis1_tdata),
      .s_axis_tkeep        (s_axis1_tkeep),
      .s_axis_tlast        (s_axis1_tlast),
      .s_axis_tvalid       (s_axis1_tvalid),
      .s_axis_tready       (s_axis1_tready),
      .br_ta_offer         (br_ta_offer[1]),
      .br_pk_beat          (br_pk_beat[1]),
      .ta_br_grant         (ta_br_grant[1]),
      .ta_br_grant_len     (ta_br_grant_len[1]),
      .pk_br_pop           (pk_br_pop[1]),
      .fsm_cut             (fsm_cut),
      .fsm_failed          (fsm_failed),
      .br_reg_keep_error   (keep_error[1]),
      .br_reg_corrected    (bridge_corrected[2]),
      .br_reg_uncorrectable(bridge_uncorrectable[2]),
      .br_fsm_loss         (bridge_loss[2]),
      .br_reg_mismatch     (bridge_mismatch[2])
  );

  ptd_axis_rx u_axis_rx1 (
      .clk             (clk),
      .rst_n           (rst_tree_n),
      .vb_br_entry     (vb_br_entry[1]),
      .vb_br_valid     (vb_br_valid[1]),
      .br_vb_ready     (br_vb_ready[1]),
      .m_axis_tdata    (m_axis1_tdata),
      .m_axis_tkeep    (m_axis1_tkeep),
      .m_axis_tlast    (m_axis1_tlast),
      .m_axis_tuser    (m_axis1_tuser),
      .m_axis_tvalid   (m_axis1_tvalid),
      .m_axis_tready   (m_axis1_tready),
      .br_reg_corrected(bridge_corrected[3]),
      .br_reg_mismatch (bridge_mismatch[3]),
      .br_reg_loss     (stream_loss[1])
  );

  ptd_axis_tx u_axis_tx2 (
      .clk                 (clk),
      .rst_n               (rst_tree_n),
      .s_axis_tdata        (s_axis2_tdata),
      .s_axis_tkeep        (s_axis2_tkeep),
      .s_axis_tlast        (s_axis2_tlast),
      .s_axis_tvalid       (s_axis2_tvalid),
      .s_axis_tready       (s_axis2_tready),
      .br_ta_offer         (br_ta_offer[2]),
      .br_pk_beat          (br_pk_beat[2]),
      .ta_br_grant         (ta_br_grant[2]),
      .ta_br_grant_len     (ta_br_grant_len[2]),
      .pk_br_pop           (pk_br_pop[2]),
      .fsm_cut             (fsm_cut),
      .fsm_failed          (fsm_failed),
      .br_reg_keep_error   (keep_error[2]),
      .br_reg_corrected    (bridge_corrected[4]),
      .br_reg_uncorrectable(bridge_uncorrectable[4]),
      .br_fsm_loss         (bridge_loss[4]),
      .br_reg_mismatch     (bridge_mismatch[4])
  );

  ptd_axis_rx u_axis_rx2 (
      .clk             (clk),
      .rst_n           (rst_tree_n),
      .vb_br_entry     (vb_br_entry[2]),
      .vb_br_valid     (vb_br_valid[2]),
      .br_vb_ready     (br_vb_ready[2]),
      .m_axis_tdata    (m_axis2_tdata),
      .m_axis_tkeep    (m_axis2_tkeep),
      .m_axis_tlast    (m_axis2_tlast),
      .m_axis_tuser    (m_axis2_tuser),
      .m_axis_tvalid   (m_axis2_tvalid),
      .m_axis_tready   (m_axis2_tready),
      .br_reg_corrected(bridge_corrected[5]),
      .br_reg_mismatch (bridge_mismatch[5]),
      .br_reg_loss     (stream_loss[2])
  );

  ptd_axis_tx u_axis_tx3 (
      .clk                 (clk),
      .rst_n               (rst_tree_n),
      .s_axis_tdata        (s_axis3_tdata),
      .s_axis_tkeep        (s_axis3_tkeep),
      .s_axis_tlast        (s_axis3_tlast),
      .s_axis_tvalid       (s_axis3_tvalid),
      .s_axis_tready       (s_axis3_tready),
      .br_ta_offer         (br_ta_offer[3]),
      .br_pk_beat          (br_pk_beat[3]),
      .ta_br_grant         (ta_br_grant[3]),
      .ta_br_grant_len     (ta_br_grant_len[3]),
      .pk_br_pop           (pk_br_pop[3]),
      .fsm_cut             (fsm_cut),
      .fsm_failed          (fsm_failed),
      .br_reg_keep_error   (keep_error[3]),
      .br_reg_corrected    (bridge_corrected[6]),
      .br_reg_uncorrectable(bridge_uncorrectable[6]),
      .br_fsm_loss         (bridge_loss[6]),
      .br_reg_mismatch     (bridge_mismatch[6])
  );

  ptd_axis_rx u_axis_rx3 (
      .clk             (clk),
      .rst_n           (rst_tree_n),
      .vb_br_entry     (vb_br_entry[3]),
      .vb_br_valid     (vb_br_valid[3]),
      .br_vb_ready     (br_vb_ready[3]),
      .m_axis_tdata    (m_axis3_tdata),
      .m_axis_tkeep    (m_axis3_tkeep),
      .m_axis_tlast    (m_axis3_tlast),
      .m_axis_tuser    (m_axis3_tuser),
      .m_axis_tvalid   (m_axis3_tvalid),
      .m_axis_tready   (m_axis3_tready),
      .br_reg_corrected(bridge_corrected[7]),
      .br_reg_mismatch (bridge_mismatch[7]),
      .br_reg_loss     (stream_loss[3])
  );

endmodule
