module ptd_axi_sub_chk
  import ptd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       s_axi_awvalid,
    input logic                                       s_axi_awready,
    input logic       [                 AXI_ID_W-1:0] s_axi_awid,
    input logic       [               AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic       [                          7:0] s_axi_awlen,
    input logic                                       s_axi_wvalid,
    input logic                                       s_axi_wready,
    input logic       [               AXI_DATA_W-1:0] s_axi_wdata,
    input logic       [               AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                                       s_axi_wlast,
    input logic                                       s_axi_arvalid,
    input logic                                       s_axi_arready,
    input logic       [                 AXI_ID_W-1:0] s_axi_arid,
    input logic       [               AXI_ADDR_W-1:0] s_axi_araddr,
    input logic       [                          7:0] s_axi_arlen,
    input logic                                       s_axi_bvalid,
    input logic                                       s_axi_bready,
    input logic       [                 AXI_ID_W-1:0] s_axi_bid,
    input logic       [                          1:0] s_axi_bresp,
    input logic                                       s_axi_rvalid,
    input logic                                       s_axi_rready,
    input logic       [                 AXI_ID_W-1:0] s_axi_rid,
    input logic       [               AXI_DATA_W-1:0] s_axi_rdata,
    input logic       [                          1:0] s_axi_rresp,
    input logic                                       s_axi_rlast,
    /* verilator lint_off UNUSEDSIGNAL */  // only the held count is checked
    input txc_offer_t                                 br_ta_offer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       ta_br_grant,
    input logic       [                SEG_LEN_W-1:0] ta_br_grant_len,
    input logic                                       pk_br_pop,
    input logic                                       br_vb_ready,
    input logic                                       committed,
    input logic                                       aw_pop,
    input logic                                       ar_pop,
    input logic                                       w_pop,
    input logic                                       aw_staged,
    input logic                                       ar_staged,
    input logic                                       w_staged,
    input logic                                       w_count_match,
    input logic                                       w_grant_drop,
    input logic                                       seg_full_match,
    input logic                                       write_head_match,
    input logic                                       read_head_match,
    input logic       [      $clog2(INGRESS_DEPTH):0] w_used,
    input logic       [$clog2(AXI_OUTSTANDING+1)-1:0] read_total,
    input logic       [$clog2(AXI_OUTSTANDING+1)-1:0] write_total,
    input logic                                       r_resp_go,
    input logic                                       b_resp_go,
    input logic                                       read_busy,
    input logic                                       read_doomed,
    input logic                                       write_busy,
    input logic                                       write_doomed,
    input logic                                       r_held,
    input logic                                       resp_last,
    input logic                                       tracker_last,
    input logic       [                          1:0] s_axi_awburst,
    input logic       [                          2:0] s_axi_awsize,
    input logic       [                          1:0] s_axi_arburst,
    input logic       [                          2:0] s_axi_arsize,
    input logic                                       br_fsm_loss,
    input logic                                       fsm_cut,
    input logic                                       fsm_failed,
    input logic                                       read_all_doomed,
    input logic                                       write_all_doomed,
    input logic                                       queues_empty
);

  // registered readies
  a_ready_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !(s_axi_awready || s_axi_wready || s_axi_arready || br_vb_ready))
  else $error("ptd_axi_sub: ready asserted in or directly after reset");

  // handshake stability
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && !s_axi_awready |=>
      s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen}
  ))
  else $error("ptd_axi_sub: AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready |=>
      s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else $error("ptd_axi_sub: W changed before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !s_axi_arready |=>
      s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen}
  ))
  else $error("ptd_axi_sub: AR changed before ARREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("ptd_axi_sub: B changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("ptd_axi_sub: R changed before RREADY");

  // outstanding limits and ingress bounds
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(read_total) + int'(s_axi_rvalid && r_held) <= AXI_OUTSTANDING)
  else $error("ptd_axi_sub: more than %0d reads outstanding", AXI_OUTSTANDING);

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(write_total) + int'(s_axi_bvalid) <= AXI_OUTSTANDING)
  else $error("ptd_axi_sub: more than %0d writes outstanding", AXI_OUTSTANDING);

  a_w_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(w_used) <= INGRESS_DEPTH)
  else $error("ptd_axi_sub: write data ingress overflow");

  // responses against the tracker
  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_resp_go |-> read_busy && !read_doomed)
  else $error("ptd_axi_sub: R beat for an id without a live outstanding read");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_resp_go |-> resp_last == tracker_last)
  else $error("ptd_axi_sub: RLAST does not match the burst length");

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_resp_go |-> write_busy && !write_doomed)
  else $error("ptd_axi_sub: B for an id without a live outstanding write");

  // channel port rules
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(br_ta_offer.held) <= MAX_SEG_BEATS)
  else $error("ptd_axi_sub: offer held above a segment");

  a_grant_len :
  assert property (@(posedge clk) disable iff (!rst_n) ta_br_grant |->
      ta_br_grant_len != '0 && ta_br_grant_len <= br_ta_offer.held)
  else $error("ptd_axi_sub: grant of %0d beats with %0d held", ta_br_grant_len, br_ta_offer.held);

  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n) pk_br_pop |-> committed)
  else $error("ptd_axi_sub: pop without a committed beat");

  // output stages
  a_aw_staged :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pop |-> aw_staged)
  else $error("ptd_axi_sub: AW header popped before it reached the output stage");

  a_ar_staged :
  assert property (@(posedge clk) disable iff (!rst_n) ar_pop |-> ar_staged)
  else $error("ptd_axi_sub: AR header popped before it reached the output stage");

  a_w_staged :
  assert property (@(posedge clk) disable iff (!rst_n) w_pop |-> w_staged)
  else $error("ptd_axi_sub: W beat taken before it reached the output stage");

  // registered copies of pointer arithmetic
  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n) w_count_match)
  else $error("ptd_axi_sub: uncommitted W count differs from the buffer pointers");

  a_w_grant_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !w_grant_drop)
  else $error("ptd_axi_sub: write segment granted while W beats are dropped");

  a_seg_full :
  assert property (@(posedge clk) disable iff (!rst_n) seg_full_match)
  else $error("ptd_axi_sub: segment order full flag differs from its pointers");

  a_write_head :
  assert property (@(posedge clk) disable iff (!rst_n) write_head_match)
  else $error("ptd_axi_sub: write head differs from the AW entry at the commit pointer");

  a_read_head :
  assert property (@(posedge clk) disable iff (!rst_n) read_head_match)
  else $error("ptd_axi_sub: read head differs from the AR entry at the commit pointer");

  // failed link
  logic failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) failed_q <= 1'b0;
    else failed_q <= fsm_failed;
  end

  a_failed_doomed :
  assert property (@(posedge clk) disable iff (!rst_n) failed_q |-> read_all_doomed &&
      write_all_doomed)
  else $error("ptd_axi_sub: transaction not doomed while the link is failed");

  a_failed_unsent :
  assert property (@(posedge clk) disable iff (!rst_n) failed_q |-> queues_empty &&
      br_ta_offer.held == '0)
  else $error("ptd_axi_sub: request left to send while the link is failed");

  // cover points
  localparam logic [2:0] FULL_SIZE = 3'($clog2(AXI_STRB_W));

  logic                aw_take;
  logic                ar_take;
  logic [         4:0] aw_burst_len;
  logic [         4:0] ar_burst_len;
  logic [AXI_ID_W-1:0] last_awid_q;
  logic [AXI_ID_W-1:0] last_arid_q;

  function automatic logic [4:0] burst_len(input logic [1:0] burst, input logic [7:0] len);
    logic [2:0] length_class;
    unique case (len)
      8'd0:    length_class = 3'd0;
      8'd1:    length_class = 3'd1;
      8'd15:   length_class = 3'd2;
      8'd255:  length_class = 3'd3;
      default: length_class = 3'd4;
    endcase
    return {burst, length_class};
  endfunction

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign aw_burst_len = burst_len(s_axi_awburst, s_axi_awlen);
  assign ar_burst_len = burst_len(s_axi_arburst, s_axi_arlen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_awid_q <= '0;
    end else if (aw_take) begin
      last_awid_q <= s_axi_awid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_arid_q <= '0;
    end else if (ar_take) begin
      last_arid_q <= s_axi_arid;
    end
  end

  // burst type above the length class of 1, 2, 16, 256 or other beats
  c_sub_write_fixed_1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd0, 3'd0});

  c_sub_write_fixed_2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd0, 3'd1});

  c_sub_write_fixed_16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd0, 3'd2});

  c_sub_write_incr_1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd1, 3'd0});

  c_sub_write_incr_2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd1, 3'd1});

  c_sub_write_incr_16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd1, 3'd2});

  c_sub_write_incr_256 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd1, 3'd3});

  c_sub_write_wrap_2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd2, 3'd1});

  c_sub_write_wrap_16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_burst_len == {2'd2, 3'd2});

  c_sub_read_fixed_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd0, 3'd0});

  c_sub_read_fixed_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd0, 3'd1});

  c_sub_read_fixed_16 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd0, 3'd2});

  c_sub_read_incr_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd1, 3'd0});

  c_sub_read_incr_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd1, 3'd1});

  c_sub_read_incr_16 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd1, 3'd2});

  c_sub_read_incr_256 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd1, 3'd3});

  c_sub_read_wrap_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd2, 3'd1});

  c_sub_read_wrap_16 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_burst_len == {2'd2, 3'd2});

  c_sub_narrow_write :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && s_axi_awsize < FULL_SIZE);

  c_sub_narrow_read :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && s_axi_arsize < FULL_SIZE);

  c_sub_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready && s_axi_wstrb != '1 && s_axi_wstrb != '0);

  c_sub_reads_32 :
  cover property (@(posedge clk) disable iff (!rst_n) read_total == AXI_OUTSTANDING);

  c_sub_writes_32 :
  cover property (@(posedge clk) disable iff (!rst_n) write_total == AXI_OUTSTANDING);

  // a request behind an outstanding one of the same ID, whose order must hold
  c_sub_read_same_id :
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && read_total != '0 && s_axi_arid == last_arid_q);

  c_sub_write_same_id :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_take && write_total != '0 && s_axi_awid == last_awid_q);

  c_sub_cut_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n)
      fsm_cut && read_total != '0 && write_total != '0 && w_used != '0);

  c_loss_sub_word :
  cover property (@(posedge clk) disable iff (!rst_n) br_fsm_loss);

  c_sub_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && !s_axi_awready);

  c_sub_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready);

  c_sub_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !s_axi_arready);

  c_sub_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready);

  c_sub_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready);

endmodule

bind ptd_axi_sub ptd_axi_sub_chk u_ptd_axi_sub_chk (
    .*,
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n(rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .committed(u_req.seg_wr_q != u_req.seg_rd_q),
    .aw_pop(u_req.aw_pop),
    .ar_pop(u_req.ar_pop),
    .w_pop(u_req.pop_w || u_req.drop_w),
    .aw_staged(u_req.aw_head_valid_q),
    .ar_staged(u_req.ar_head_valid_q),
    .w_staged(u_req.w_head_valid_q),
    .w_count_match(u_req.w_uncommitted == u_req.w_wr_q - u_req.w_commit_q),
    .w_grant_drop(u_req.w_grant && u_req.drop_w),
    .seg_full_match(u_req.seg_full == (u_req.seg_wr_q - u_req.seg_rd_q == 4'(8))),
    .write_head_match(u_req.write_head_q.valid == (u_req.aw_commit_q != u_req.aw_wr_q) &&
        (!u_req.write_head_q.valid ||
        u_req.write_head_q == u_req.write_entry(
        1'b1, u_req.aw_ctrl_q[u_req.aw_commit_index]
    ))),
    .read_head_match(u_req.read_head_q.valid == (u_req.ar_commit_q != u_req.ar_wr_q) &&
        (!u_req.read_head_q.valid ||
        u_req.read_head_q.id == u_req.ar_id_q[u_req.ar_commit_index])),
    .w_used(u_req.w_wr_q - u_req.w_rd_q),
    .read_total(u_rsp.read_total),
    .write_total(u_rsp.write_total),
    .r_resp_go(u_rsp.r_resp_go),
    .b_resp_go(u_rsp.b_resp_go),
    .read_busy(u_rsp.read_busy),
    .read_doomed(u_rsp.read_doomed),
    .write_busy(u_rsp.write_busy),
    .write_doomed(u_rsp.write_doomed),
    .r_held(u_rsp.r_held_q),
    .resp_last(u_rsp.in_flag.last),
    .tracker_last(u_rsp.read_update_pop),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arsize(s_axi_arsize),
    .br_fsm_loss(br_fsm_loss),
    .fsm_cut(fsm_cut),
    .fsm_failed(fsm_failed),
    .read_all_doomed(u_rsp.u_read_tracker.doomed_q == u_rsp.u_read_tracker.count_q),
    .write_all_doomed(u_rsp.u_write_tracker.doomed_q == u_rsp.u_write_tracker.count_q),
    .queues_empty(u_req.aw_wr_q == u_req.aw_commit_q && u_req.ar_wr_q == u_req.ar_commit_q &&
        u_req.seg_wr_q == u_req.seg_rd_q)
);
