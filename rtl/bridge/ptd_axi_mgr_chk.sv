module ptd_axi_mgr_chk
  import ptd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       m_axi_awvalid,
    input logic                                       m_axi_awready,
    input logic       [                 AXI_ID_W-1:0] m_axi_awid,
    input logic       [               AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic       [                          7:0] m_axi_awlen,
    input logic                                       m_axi_wvalid,
    input logic                                       m_axi_wready,
    input logic       [               AXI_DATA_W-1:0] m_axi_wdata,
    input logic       [               AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                                       m_axi_wlast,
    input logic                                       m_axi_arvalid,
    input logic                                       m_axi_arready,
    input logic       [                 AXI_ID_W-1:0] m_axi_arid,
    input logic       [               AXI_ADDR_W-1:0] m_axi_araddr,
    input logic       [                          7:0] m_axi_arlen,
    input logic                                       m_axi_bvalid,
    input logic                                       m_axi_bready,
    input logic       [                 AXI_ID_W-1:0] m_axi_bid,
    input logic       [                          1:0] m_axi_bresp,
    input logic                                       m_axi_rvalid,
    input logic                                       m_axi_rready,
    input logic       [                 AXI_ID_W-1:0] m_axi_rid,
    input logic       [               AXI_DATA_W-1:0] m_axi_rdata,
    input logic       [                          1:0] m_axi_rresp,
    input logic                                       m_axi_rlast,
    /* verilator lint_off UNUSEDSIGNAL */  // flag mask and last bytes are not checked
    input txc_offer_t                                 br_ta_offer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       ta_br_grant,
    input logic       [                SEG_LEN_W-1:0] ta_br_grant_len,
    input logic                                       pk_br_pop,
    input logic                                       br_vb_ready,
    input logic                                       committed,
    input logic       [      $clog2(INGRESS_DEPTH):0] rsp_used,
    input logic       [$clog2(AXI_OUTSTANDING+1)-1:0] read_total,
    input logic       [$clog2(AXI_OUTSTANDING+1)-1:0] write_total,
    input logic                                       read_known,
    input logic                                       write_known,
    input logic                                       aw_at_head,
    input logic                                       w_at_head,
    input logic                                       w_open,
    input logic                                       w_load,
    input logic                                       w_eop,
    input logic                                       w_last,
    input logic                                       ar_uncorrectable,
    input logic                                       aw_uncorrectable,
    input logic                                       w_uncorrectable,
    input logic                                       fsm_cut,
    input logic                                       br_fsm_loss
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  logic [IDS-1:0] r_open_q;
  logic r_segment, r_segment_eop;

  // registered readies
  a_ready_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !(m_axi_rready || m_axi_bready || br_vb_ready))
  else $error("ptd_axi_mgr: ready asserted in or directly after reset");

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_axi_rready && m_axi_bready))
  else $error("ptd_axi_mgr: R and B ready together");

  // handshake stability
  // An uncorrectable output register may change its pins under valid, because a double error
  // is delivered as it decodes, or as a W beat with null strobes.
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && ($stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ) || aw_uncorrectable))
  else $error("ptd_axi_mgr: AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && ($stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ) || w_uncorrectable))
  else $error("ptd_axi_mgr: W changed before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && ($stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ) || ar_uncorrectable))
  else $error("ptd_axi_mgr: AR changed before ARREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else $error("ptd_axi_mgr: B changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else $error("ptd_axi_mgr: R changed before RREADY");

  // outstanding limits and responses
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(read_total) <= AXI_OUTSTANDING)
  else $error("ptd_axi_mgr: more than %0d reads outstanding", AXI_OUTSTANDING);

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(write_total) <= AXI_OUTSTANDING)
  else $error("ptd_axi_mgr: more than %0d writes outstanding", AXI_OUTSTANDING);

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> read_known)
  else $error("ptd_axi_mgr: R for id %0d without an outstanding read", m_axi_rid);

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready |-> write_known)
  else $error("ptd_axi_mgr: B for id %0d without an outstanding write", m_axi_bid);

  a_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_used) <= INGRESS_DEPTH)
  else $error("ptd_axi_mgr: response ingress overflow");

  // request packet framing
  a_aw_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_at_head |-> !w_open)
  else $error("ptd_axi_mgr: write header while a write packet is open");

  a_w_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) w_at_head |-> w_open)
  else $error("ptd_axi_mgr: write data without an open write packet");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_load |-> w_eop == w_last)
  else $error("ptd_axi_mgr: write packet end does not match AWLEN");

  // channel port rules
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(br_ta_offer.held) <= MAX_SEG_BEATS)
  else $error("ptd_axi_mgr: offer held above a segment");

  a_grant_len :
  assert property (@(posedge clk) disable iff (!rst_n) ta_br_grant |->
      ta_br_grant_len != '0 && ta_br_grant_len <= br_ta_offer.held)
  else $error("ptd_axi_mgr: grant of %0d beats with %0d held", ta_br_grant_len, br_ta_offer.held);

  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n) pk_br_pop |-> committed)
  else $error("ptd_axi_mgr: pop without a committed beat");

  // response packet framing
  assign r_segment = ta_br_grant && !fsm_cut && br_ta_offer.kind == KIND_READ;
  assign r_segment_eop = br_ta_offer.eop_held && ta_br_grant_len == br_ta_offer.held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q <= '0;
    end else if (fsm_cut) begin
      r_open_q <= '0;
    end else if (r_segment) begin
      r_open_q[br_ta_offer.id] <= !r_segment_eop;
    end
  end

  a_r_packet :
  assert property (@(posedge clk) disable iff (!rst_n) r_segment |->
      br_ta_offer.sop != r_open_q[br_ta_offer.id])
  else
    $error(
        "ptd_axi_mgr: R segment of id %0d with sop %0d while its packet is %s",
        $sampled(
            br_ta_offer.id
        ),
        $sampled(
            br_ta_offer.sop
        ),
        $sampled(
            r_open_q[br_ta_offer.id]
        ) ? "open" : "closed"
    );

  // cover points
  c_loss_manager_word :
  cover property (@(posedge clk) disable iff (!rst_n) br_fsm_loss);

  c_mgr_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

  c_mgr_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  c_mgr_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  c_mgr_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready);

  c_mgr_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready);

endmodule

bind ptd_axi_mgr ptd_axi_mgr_chk u_ptd_axi_mgr_chk (
    .*,
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n           (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .committed       (u_rsp.queue_q.rd != u_rsp.queue_q.commit),
    .rsp_used        (u_rsp.queue_q.wr - u_rsp.queue_q.rd),
    .read_total      (read_total_q),
    .write_total     (write_total_q),
    .read_known      (read_track_q[m_axi_rid].count != '0),
    .write_known     (write_track_q[m_axi_bid].count != '0),
    .aw_at_head      (in_valid && !hold && in_kind == KIND_WRITE && in_sop),
    .w_at_head       (in_valid && !hold && in_kind == KIND_WRITE && !in_sop),
    .w_open          (w_open_q),
    .w_load          (w_load),
    .w_eop           (in_eop),
    .w_last          (w_left_q == 9'd1),
    .ar_uncorrectable(|ar_double),
    .aw_uncorrectable(|aw_double),
    .w_uncorrectable (|w_double)
);
