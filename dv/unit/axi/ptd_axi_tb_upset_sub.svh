`include "tb_upset.svh"

// never-upset subordinate bridge in lockstep
localparam int unsigned SUB_UPSET_REGS = 34;
localparam int unsigned SUB_UPSET_ROUNDS = 50;

logic [AXI_ID_W-1:0] sub_ref_bid, sub_ref_rid;
logic [1:0] sub_ref_bresp, sub_ref_rresp;
logic sub_ref_awready, sub_ref_wready, sub_ref_arready, sub_ref_bvalid, sub_ref_rvalid;
logic sub_ref_rlast, sub_ref_vb_ready, sub_ref_mismatch;
logic sub_ref_corrected, sub_ref_uncorrectable, sub_ref_loss;
logic [AXI_DATA_W-1:0] sub_ref_rdata;
txc_offer_t sub_ref_offer;
txc_beat_t sub_ref_beat;

ptd_axi_sub u_sub_ref (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awid     (u_sub.s_axi_awid),
    .s_axi_awaddr   (u_sub.s_axi_awaddr),
    .s_axi_awlen    (u_sub.s_axi_awlen),
    .s_axi_awsize   (u_sub.s_axi_awsize),
    .s_axi_awburst  (u_sub.s_axi_awburst),
    .s_axi_awlock   (u_sub.s_axi_awlock),
    .s_axi_awcache  (u_sub.s_axi_awcache),
    .s_axi_awprot   (u_sub.s_axi_awprot),
    .s_axi_awqos    (u_sub.s_axi_awqos),
    .s_axi_awregion (u_sub.s_axi_awregion),
    .s_axi_awvalid  (u_sub.s_axi_awvalid),
    .s_axi_awready  (sub_ref_awready),
    .s_axi_wdata    (u_sub.s_axi_wdata),
    .s_axi_wstrb    (u_sub.s_axi_wstrb),
    .s_axi_wlast    (u_sub.s_axi_wlast),
    .s_axi_wvalid   (u_sub.s_axi_wvalid),
    .s_axi_wready   (sub_ref_wready),
    .s_axi_bid      (sub_ref_bid),
    .s_axi_bresp    (sub_ref_bresp),
    .s_axi_bvalid   (sub_ref_bvalid),
    .s_axi_bready   (u_sub.s_axi_bready),
    .s_axi_arid     (u_sub.s_axi_arid),
    .s_axi_araddr   (u_sub.s_axi_araddr),
    .s_axi_arlen    (u_sub.s_axi_arlen),
    .s_axi_arsize   (u_sub.s_axi_arsize),
    .s_axi_arburst  (u_sub.s_axi_arburst),
    .s_axi_arlock   (u_sub.s_axi_arlock),
    .s_axi_arcache  (u_sub.s_axi_arcache),
    .s_axi_arprot   (u_sub.s_axi_arprot),
    .s_axi_arqos    (u_sub.s_axi_arqos),
    .s_axi_arregion (u_sub.s_axi_arregion),
    .s_axi_arvalid  (u_sub.s_axi_arvalid),
    .s_axi_arready  (sub_ref_arready),
    .s_axi_rid      (sub_ref_rid),
    .s_axi_rdata    (sub_ref_rdata),
    .s_axi_rresp    (sub_ref_rresp),
    .s_axi_rlast    (sub_ref_rlast),
    .s_axi_rvalid   (sub_ref_rvalid),
    .s_axi_rready   (u_sub.s_axi_rready),
    .br_ta_offer    (sub_ref_offer),
    .br_pk_beat     (sub_ref_beat),
    .ta_br_grant    (u_sub.ta_br_grant),
    .ta_br_grant_len(u_sub.ta_br_grant_len),
    .pk_br_pop      (u_sub.pk_br_pop),
    .vb_br_entry    (u_sub.vb_br_entry),
    .vb_br_valid    (u_sub.vb_br_valid),
    .br_vb_ready    (sub_ref_vb_ready),
    .fsm_cut        (u_sub.fsm_cut),
    .fsm_link_up    (u_sub.fsm_link_up),
    .fsm_failed     (u_sub.fsm_failed),
    .br_reg_corrected    (sub_ref_corrected),
    .br_reg_uncorrectable(sub_ref_uncorrectable),
    .br_fsm_loss         (sub_ref_loss),
    .br_reg_mismatch(sub_ref_mismatch)
);

// lockstep compare, payload only where its valid qualifies it
int unsigned sub_lockstep_checks = 0;
int unsigned sub_lockstep_errors = 0;

always @(posedge clk) begin
  if (rst_n) begin
    bit same;
    same = s_awready == sub_ref_awready && s_wready == sub_ref_wready &&
        s_arready == sub_ref_arready && s_bvalid == sub_ref_bvalid &&
        s_rvalid == sub_ref_rvalid && rsp_entry_ready == sub_ref_vb_ready &&
        req_offer == sub_ref_offer && !sub_ref_mismatch;
    if (s_bvalid) same &= s_bid == sub_ref_bid && s_bresp == sub_ref_bresp;
    if (s_rvalid) begin
      same &= s_rid == sub_ref_rid && s_rresp == sub_ref_rresp && s_rlast == sub_ref_rlast &&
          s_rdata == sub_ref_rdata;
    end
    if (req_pop) same &= req_beat == sub_ref_beat;
    sub_lockstep_checks++;
    if (!same && sub_lockstep_errors < 10) begin
      sub_lockstep_errors++;
      fail($sformatf("subordinate differs from its lockstep copy at cycle %0d", cycle));
    end
  end
end

// upset campaign
bit sub_upset_enable = 1'b0;
bit sub_upset_done = 1'b0;
int unsigned sub_upsets = 0;
int unsigned sub_mismatch_cycles = 0;
bit [SUB_UPSET_REGS-1:0] sub_upset_hit = '0;
bit [2:0] sub_upset_copy_used = '0;
int unsigned rng_upset;

always @(posedge clk) begin
  if (rst_n && u_sub.br_reg_mismatch) sub_mismatch_cycles++;
end

task sub_upset_apply(input int unsigned target, input int unsigned copy,
                     input int unsigned bit_index);
  logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
  case (target)
    0: `TB_UPSET(u_sub.u_req.u_aw_ptr, copy, bit_index)
    1: `TB_UPSET(u_sub.u_req.u_ar_ptr, copy, bit_index)
    2: `TB_UPSET(u_sub.u_req.u_aw_ctrl, copy, bit_index)
    3: `TB_UPSET(u_sub.u_req.u_ar_id, copy, bit_index)
    4: `TB_UPSET(u_sub.u_req.u_w_state, copy, bit_index)
    5: `TB_UPSET(u_sub.u_req.u_w_side, copy, bit_index)
    6: `TB_UPSET(u_sub.u_req.u_burst_count, copy, bit_index)
    7: `TB_UPSET(u_sub.u_req.u_seg_mem, copy, bit_index)
    8: `TB_UPSET(u_sub.u_req.u_seg_state, copy, bit_index)
    9: `TB_UPSET(u_sub.u_req.u_open_state, copy, bit_index)
    10: `TB_UPSET(u_sub.u_rsp.u_in_state, copy, bit_index)
    11: `TB_UPSET(u_sub.u_rsp.u_write_seq, copy, bit_index)
    12: `TB_UPSET(u_sub.u_rsp.u_write_blocked, copy, bit_index)
    13: `TB_UPSET(u_sub.u_rsp.u_r_held, copy, bit_index)
    14: `TB_UPSET(u_sub.u_rsp.u_r_port, copy, bit_index)
    15: `TB_UPSET(u_sub.u_rsp.u_b_port, copy, bit_index)
    16: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_total, copy, bit_index)
    17: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_count, copy, bit_index)
    18: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_doomed, copy, bit_index)
    19: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_slot_busy, copy, bit_index)
    20: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_slot_next, copy, bit_index)
    21: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_slot_info, copy, bit_index)
    22: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_head, copy, bit_index)
    23: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_tail, copy, bit_index)
    24: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_total, copy, bit_index)
    25: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_count, copy, bit_index)
    26: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_doomed, copy, bit_index)
    27: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_slot_busy, copy, bit_index)
    28: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_slot_next, copy, bit_index)
    29: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_slot_info, copy, bit_index)
    30: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_head, copy, bit_index)
    31: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_tail, copy, bit_index)
    32: `TB_UPSET(u_sub.u_rsp.u_read_tracker.u_drain, copy, bit_index)
    default: `TB_UPSET(u_sub.u_rsp.u_write_tracker.u_drain, copy, bit_index)
  endcase
endtask

initial begin
  int unsigned order[SUB_UPSET_REGS];
  sub_upset_enable = $test$plusargs("upset_sub");
  rng_upset = 32'h5851_F42D ^ (seed * 32'h2C1B_3C6D);
  if (sub_upset_enable) begin
    @(posedge rst_n);
    repeat (20) @(posedge clk);

    // every register once per round, in a new order each round
    for (int round = 0; round < SUB_UPSET_ROUNDS; round++) begin
      for (int k = 0; k < SUB_UPSET_REGS; k++) order[k] = k;
      for (int k = SUB_UPSET_REGS - 1; k > 0; k--) begin
        int unsigned other, held;
        other = pick(rng_upset, k + 1);
        held = order[k];
        order[k] = order[other];
        order[other] = held;
      end
      for (int k = 0; k < SUB_UPSET_REGS; k++) begin
        int unsigned copy;
        repeat (1 + pick(rng_upset, 24)) @(posedge clk);
        @(negedge clk);
        copy = pick(rng_upset, 3);
        sub_upset_apply(order[k], copy, xorshift(rng_upset));
        sub_upset_hit[order[k]]   = 1'b1;
        sub_upset_copy_used[copy] = 1'b1;
        sub_upsets++;
      end
    end
    repeat (3) @(posedge clk);

    if (sub_mismatch_cycles != sub_upsets) begin
      fail($sformatf("%0d upsets gave %0d mismatch cycles", sub_upsets, sub_mismatch_cycles));
    end
    if (!(&sub_upset_hit) || !(&sub_upset_copy_used)) fail("upsets missed a register or a copy");
    if (sub_lockstep_checks == 0) fail("lockstep copy never compared");
    $display("%0d upsets in %0d voted registers, %0d mismatch cycles, %0d lockstep checks",
             sub_upsets, SUB_UPSET_REGS, sub_mismatch_cycles, sub_lockstep_checks);
    sub_upset_done = 1'b1;
  end
end

final begin
  if (sub_upset_enable && !sub_upset_done) begin
    $display("TEST FAILED: upset campaign ended after %0d of %0d upsets", sub_upsets,
             SUB_UPSET_ROUNDS * SUB_UPSET_REGS);
  end
end
