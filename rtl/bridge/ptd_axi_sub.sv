module ptd_axi_sub
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // axi subordinate port
    input logic [AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [3:0] s_axi_awcache,
    input logic [2:0] s_axi_awprot,
    input logic [3:0] s_axi_awqos,
    input logic [3:0] s_axi_awregion,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [AXI_ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arlock,
    input logic [3:0] s_axi_arcache,
    input logic [2:0] s_axi_arprot,
    input logic [3:0] s_axi_arqos,
    input logic [3:0] s_axi_arregion,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    // outgoing channel port (requests)
    output txc_offer_t br_ta_offer,
    output txc_beat_t br_pk_beat,
    input logic ta_br_grant,
    input logic [SEG_LEN_W-1:0] ta_br_grant_len,
    input logic pk_br_pop,
    // incoming receive buffer (responses)
    input rx_entry_t vb_br_entry,
    input logic vb_br_valid,
    output logic br_vb_ready,
    // control
    input logic fsm_cut,
    // verilator lint_off UNUSEDSIGNAL
    input logic fsm_link_up,  // requests wait in the queues while the link is down
    // verilator lint_on UNUSEDSIGNAL
    input logic fsm_failed,
    output logic br_reg_mismatch
);

  mm_hdr_t aw_hdr, ar_hdr;
  logic aw_take, ar_take, w_last_take;
  logic req_reg_mismatch, rsp_reg_mismatch;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign w_last_take = s_axi_wvalid && s_axi_wready && s_axi_wlast;

  always_comb begin
    aw_hdr = '0;
    aw_hdr.id = s_axi_awid;
    aw_hdr.addr = s_axi_awaddr;
    aw_hdr.len = s_axi_awlen;
    aw_hdr.size = s_axi_awsize;
    aw_hdr.burst = s_axi_awburst;
    aw_hdr.lock = s_axi_awlock;
    aw_hdr.cache = s_axi_awcache;
    aw_hdr.prot = s_axi_awprot;
    aw_hdr.qos = s_axi_awqos;
    aw_hdr.region = s_axi_awregion;
    ar_hdr = '0;
    ar_hdr.id = s_axi_arid;
    ar_hdr.addr = s_axi_araddr;
    ar_hdr.len = s_axi_arlen;
    ar_hdr.size = s_axi_arsize;
    ar_hdr.burst = s_axi_arburst;
    ar_hdr.lock = s_axi_arlock;
    ar_hdr.cache = s_axi_arcache;
    ar_hdr.prot = s_axi_arprot;
    ar_hdr.qos = s_axi_arqos;
    ar_hdr.region = s_axi_arregion;
  end

  // requests toward the far die
  ptd_axi_sub_req u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_aw_hdr     (aw_hdr),
      .axi_aw_take    (aw_take),
      .axi_ar_hdr     (ar_hdr),
      .axi_ar_take    (ar_take),
      .axi_w_data     (s_axi_wdata),
      .axi_w_strb     (s_axi_wstrb),
      .axi_w_last     (s_axi_wlast),
      .axi_w_valid    (s_axi_wvalid),
      .axi_w_ready_q  (s_axi_wready),
      .br_ta_offer    (br_ta_offer),
      .br_pk_beat     (br_pk_beat),
      .ta_br_grant    (ta_br_grant),
      .ta_br_grant_len(ta_br_grant_len),
      .pk_br_pop      (pk_br_pop),
      .fsm_cut        (fsm_cut),
      .fsm_failed     (fsm_failed),
      .reg_mismatch   (req_reg_mismatch)
  );

  // tracker and responses
  ptd_axi_sub_rsp u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_aw_take    (aw_take),
      .axi_aw_id      (s_axi_awid),
      .axi_ar_take    (ar_take),
      .axi_ar_id      (s_axi_arid),
      .axi_ar_len     (s_axi_arlen),
      .axi_w_last_take(w_last_take),
      .axi_aw_ready_q (s_axi_awready),
      .axi_ar_ready_q (s_axi_arready),
      .axi_b_id_q     (s_axi_bid),
      .axi_b_resp_q   (s_axi_bresp),
      .axi_b_valid_q  (s_axi_bvalid),
      .axi_b_ready    (s_axi_bready),
      .axi_r_id_q     (s_axi_rid),
      .axi_r_data_q   (s_axi_rdata),
      .axi_r_resp_q   (s_axi_rresp),
      .axi_r_last_q   (s_axi_rlast),
      .axi_r_valid_q  (s_axi_rvalid),
      .axi_r_ready    (s_axi_rready),
      .vb_br_entry    (vb_br_entry),
      .vb_br_valid    (vb_br_valid),
      .br_vb_ready    (br_vb_ready),
      .fsm_cut        (fsm_cut),
      .fsm_failed     (fsm_failed),
      .reg_mismatch   (rsp_reg_mismatch)
  );

  assign br_reg_mismatch = req_reg_mismatch || rsp_reg_mismatch;

endmodule
