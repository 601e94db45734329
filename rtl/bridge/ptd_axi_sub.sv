module ptd_axi_sub
  import ptd_pkg::*;
(
    input logic clk,
    input ptd_pkg::rst_tree_t rst_n,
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
    output logic [1:0] br_reg_corrected,
    output logic [1:0] br_reg_uncorrectable,
    output logic br_fsm_loss,
    output logic br_reg_mismatch
);

  localparam int unsigned HDR_QWORDS = 2;
  localparam int unsigned HDR_CODE_W = HDR_QWORDS * CODE_W;

  /* verilator lint_off UNUSEDSIGNAL */  // the upper header qwords are zero
  mm_hdr_t aw_hdr, ar_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  flag_qword_t w_flag;
  logic [HDR_CODE_W-1:0] aw_code, ar_code;
  txc_beat_t w_code;
  logic aw_take, ar_take, w_last_take;
  logic cut;
  logic req_reg_mismatch, rsp_reg_mismatch;
  logic [2:0] loss_mismatch;
  logic req_corrected, req_uncorrectable, rsp_corrected, rsp_uncorrectable, rsp_loss;
  logic [1:0] corrected_q, uncorrectable_q;

  typedef struct packed {
    logic held;
    logic pulse;
  } loss_t;

  loss_t loss_d, loss_q;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign w_last_take = s_axi_wvalid && s_axi_wready && s_axi_wlast;

  // A failed link acts as a cut for as long as it lasts. Every waiting request then completes with
  // SLVERR and leaves the queues, also when the link fails without a session and so without a cut.
  assign cut = fsm_cut || fsm_failed;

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
    w_flag = '0;
    w_flag.strb = s_axi_wstrb;
    w_flag.last = s_axi_wlast;
  end

  // encoders at the pins
  for (genvar q = 0; q < HDR_QWORDS; q++) begin : g_hdr_enc
    ptd_secded_enc u_aw_enc (
        .data(aw_hdr[q*QWORD_W+:QWORD_W]),
        .code(aw_code[q*CODE_W+:CODE_W])
    );

    ptd_secded_enc u_ar_enc (
        .data(ar_hdr[q*QWORD_W+:QWORD_W]),
        .code(ar_code[q*CODE_W+:CODE_W])
    );
  end

  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_w_enc
    ptd_secded_enc u_enc (
        .data(s_axi_wdata[q*QWORD_W+:QWORD_W]),
        .code(w_code.data[q])
    );
  end

  ptd_secded_enc u_w_flag_enc (
      .data(w_flag),
      .code(w_code.flag)
  );

  // requests toward the far die
  ptd_axi_sub_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_aw_id        (s_axi_awid),
      .axi_aw_len       (s_axi_awlen),
      .axi_aw_take      (aw_take),
      .axi_ar_id        (s_axi_arid),
      .axi_ar_take      (ar_take),
      .axi_aw_code      (aw_code),
      .axi_ar_code      (ar_code),
      .axi_w_code       (w_code),
      .axi_w_strb       (s_axi_wstrb),
      .axi_w_last       (s_axi_wlast),
      .axi_w_valid      (s_axi_wvalid),
      .axi_w_ready_q    (s_axi_wready),
      .br_ta_offer      (br_ta_offer),
      .br_pk_beat       (br_pk_beat),
      .ta_br_grant      (ta_br_grant),
      .ta_br_grant_len  (ta_br_grant_len),
      .pk_br_pop        (pk_br_pop),
      .cut              (cut),
      .reg_corrected    (req_corrected),
      .reg_uncorrectable(req_uncorrectable),
      .reg_mismatch     (req_reg_mismatch)
  );

  // tracker and responses
  ptd_axi_sub_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_aw_take      (aw_take),
      .axi_aw_id        (s_axi_awid),
      .axi_ar_take      (ar_take),
      .axi_ar_id        (s_axi_arid),
      .axi_ar_len       (s_axi_arlen),
      .axi_w_last_take  (w_last_take),
      .axi_aw_ready_q   (s_axi_awready),
      .axi_ar_ready_q   (s_axi_arready),
      .axi_b_id_q       (s_axi_bid),
      .axi_b_resp_q     (s_axi_bresp),
      .axi_b_valid_q    (s_axi_bvalid),
      .axi_b_ready      (s_axi_bready),
      .axi_r_id_q       (s_axi_rid),
      .axi_r_data       (s_axi_rdata),
      .axi_r_resp_q     (s_axi_rresp),
      .axi_r_last_q     (s_axi_rlast),
      .axi_r_valid_q    (s_axi_rvalid),
      .axi_r_ready      (s_axi_rready),
      .vb_br_entry      (vb_br_entry),
      .vb_br_valid      (vb_br_valid),
      .br_vb_ready      (br_vb_ready),
      .cut              (cut),
      .reg_corrected    (rsp_corrected),
      .reg_uncorrectable(rsp_uncorrectable),
      .reg_loss         (rsp_loss),
      .reg_mismatch     (rsp_reg_mismatch)
  );

  // error events, a held response entry gives one loss pulse until the cut flushes it
  assign loss_d.pulse = req_uncorrectable || rsp_uncorrectable || (rsp_loss && !loss_q.held);
  assign loss_d.held  = rsp_loss;

  ptd_tmr_reg #(
      .WIDTH($bits(loss_t))
  ) u_loss (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (loss_d),
      .q       (loss_q),
      .mismatch(loss_mismatch)
  );

  assign br_fsm_loss = loss_q.pulse;

  // one decoder event per side, request in bit 0
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      corrected_q <= '0;
      uncorrectable_q <= '0;
    end else begin
      corrected_q <= {rsp_corrected, req_corrected};
      uncorrectable_q <= {rsp_uncorrectable || (rsp_loss && !loss_q.held), req_uncorrectable};
    end
  end

  assign br_reg_corrected = corrected_q;
  assign br_reg_uncorrectable = uncorrectable_q;
  assign br_reg_mismatch = req_reg_mismatch || rsp_reg_mismatch || (|loss_mismatch);

endmodule
