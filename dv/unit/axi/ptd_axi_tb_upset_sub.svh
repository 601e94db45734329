`include "tb_upset.svh"

// never-upset subordinate bridge in lockstep
localparam int unsigned SUB_UPSET_REGS = 45;
localparam int unsigned SUB_UPSET_ROUNDS = 50;

logic [AXI_ID_W-1:0] sub_ref_bid, sub_ref_rid;
logic [1:0] sub_ref_bresp, sub_ref_rresp;
logic sub_ref_awready, sub_ref_wready, sub_ref_arready, sub_ref_bvalid, sub_ref_rvalid;
logic sub_ref_rlast, sub_ref_vb_ready, sub_ref_mismatch;
logic [1:0] sub_ref_corrected, sub_ref_uncorrectable;
logic sub_ref_loss;
logic [AXI_DATA_W-1:0] sub_ref_rdata;
txc_offer_t sub_ref_offer;
txc_beat_t sub_ref_beat;

ptd_axi_sub u_sub_ref (
    .clk            (clk),
    .rst_n          ({4{rst_n}}),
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

// Hsiao check bits written from the column rule (weight-3 columns in lexicographic order, then
// the rotations of 8'h1F), independent of the design's package
function automatic bit [7:0] sub_check_bits(bit [63:0] data);
  bit [7:0] column, check;
  int unsigned index;
  check = '0;
  index = 0;
  for (int a = 0; a < 8; a++) begin
    for (int b = a + 1; b < 8; b++) begin
      for (int c = b + 1; c < 8; c++) begin
        column = 8'(1 << a) | 8'(1 << b) | 8'(1 << c);
        if (data[index]) check ^= column;
        index++;
      end
    end
  end
  for (int r = 0; r < 8; r++) begin
    column = 8'({8'h1F, 8'h1F} >> (8 - r));
    if (data[56+r]) check ^= column;
  end
  return check;
endfunction

// lockstep compare, payload only where its valid qualifies it
// The manager phases send flipped words into both copies, which then must report alike.
bit sub_peer_flips = 1'b0;
int unsigned sub_lockstep_checks = 0;
int unsigned sub_code_checks = 0;
int unsigned sub_flipped_beats = 0;
int unsigned sub_flips_allowed = 0;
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
    // a flipped word must enter its output stage corrected, and leave equal to the copy
    if (u_sub.u_req.u_aw_queue.load &&
        u_sub.u_req.u_aw_queue.fetch_code != u_sub_ref.u_req.u_aw_queue.fetch_code)
      sub_flipped_beats++;
    if (u_sub.u_req.u_ar_queue.load &&
        u_sub.u_req.u_ar_queue.fetch_code != u_sub_ref.u_req.u_ar_queue.fetch_code)
      sub_flipped_beats++;
    if (u_sub.u_req.u_w_queue.load &&
        u_sub.u_req.u_w_queue.fetch_code != u_sub_ref.u_req.u_w_queue.fetch_code)
      sub_flipped_beats++;
    if (req_pop) begin
      same &= {req_beat.flag, req_beat.data} == {sub_ref_beat.flag, sub_ref_beat.data};
      if (sub_flips_allowed < 2) begin
        for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
          if (sub_ref_beat.data[q][71:64] != sub_check_bits(sub_ref_beat.data[q][63:0])) same = 0;
        end
        if (sub_ref_beat.flag[71:64] != sub_check_bits(sub_ref_beat.flag[63:0])) same = 0;
        sub_code_checks++;
      end
    end
    if (sub_peer_flips) begin
      same &= sub_corrected == sub_ref_corrected && sub_uncorrectable == sub_ref_uncorrectable &&
          sub_loss == sub_ref_loss;
    end else begin
      same &= !sub_ref_corrected;
      if (sub_flips_allowed < 2) begin
        same &= !sub_uncorrectable && !sub_loss && !sub_ref_uncorrectable && !sub_ref_loss;
      end
    end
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
    33: `TB_UPSET(u_sub.u_req.u_aw_queue.u_queue.u_bypass, copy, bit_index)
    34: `TB_UPSET(u_sub.u_req.u_ar_queue.u_queue.u_bypass, copy, bit_index)
    35: `TB_UPSET(u_sub.u_req.u_w_queue.u_queue.u_bypass, copy, bit_index)
    36: `TB_UPSET(u_sub.u_rsp.u_in_queue.u_bypass, copy, bit_index)
    37: `TB_UPSET(u_sub.u_rsp.u_in_meta, copy, bit_index)
    38: `TB_UPSET(u_sub.u_loss, copy, bit_index)
    39: `TB_UPSET(u_sub.u_req.u_aw_queue.u_fetch, copy, bit_index)
    40: `TB_UPSET(u_sub.u_req.u_ar_queue.u_fetch, copy, bit_index)
    41: `TB_UPSET(u_sub.u_req.u_w_queue.u_fetch, copy, bit_index)
    42: `TB_UPSET(u_sub.u_req.u_write_head, copy, bit_index)
    43: `TB_UPSET(u_sub.u_req.u_read_head, copy, bit_index)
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


// payload upsets, one code word at a time
localparam int unsigned SUB_PAYLOAD_TARGETS = 13;
localparam int unsigned SUB_PAYLOAD_ROUNDS = 8;
localparam int unsigned SUB_PAYLOAD_WAIT = 4000;
localparam int unsigned SUB_CORRECT_TIMEOUT = 30000;
localparam int unsigned SUB_HDR_W = 2 * CODE_W;
localparam int unsigned SUB_W_W = BEAT_CODE_W + CODE_W;

int unsigned sub_corrected_count = 0;
int unsigned sub_uncorrectable_count = 0;
int unsigned sub_payload_flips = 0;
int unsigned sub_payload_hits[SUB_PAYLOAD_TARGETS];

// forced values must come from static variables
bit [SUB_HDR_W-1:0] sub_hdr_word;
bit [SUB_W_W-1:0] sub_w_word;
bit [BEAT_CODE_W-1:0] sub_r_word;
int unsigned sub_flip_bits[2];

always @(posedge clk) begin
  if (rst_n) sub_corrected_count += $countones(sub_corrected);
  if (rst_n) sub_uncorrectable_count += $countones(sub_uncorrectable);
end

// a live ram word behind the head, or -1
function automatic int sub_behind_head(int unsigned rd, int unsigned wr, int unsigned depth,
                                       int unsigned choice);
  int unsigned used;
  used = (wr - rd) % (2 * depth);
  if (used < 2) return -1;
  return (rd + 1 + choice % (used - 1)) % depth;
endfunction

// FLIPS bits of one qword code, chosen in a word of WIDTH bits
task automatic sub_pick_bits(int unsigned width, int unsigned flips);
  int unsigned qword, first;
  qword = pick(rng_upset, width / CODE_W);
  first = pick(rng_upset, CODE_W);
  sub_flip_bits[0] = qword * CODE_W + first;
  sub_flip_bits[1] = qword * CODE_W + (first + 1 + pick(rng_upset, CODE_W - 1)) % CODE_W;
  if (flips < 2) sub_flip_bits[1] = sub_flip_bits[0];
endtask

`define SUB_FLIP_RAM(PATH, REF, WORD, INDEX) \
  if (INDEX >= 0 && PATH.u_ram.g_model.memory_q[INDEX] == REF.u_ram.g_model.memory_q[INDEX]) begin \
    WORD = PATH.u_ram.g_model.memory_q[INDEX]; \
    WORD[sub_flip_bits[0]] = ~WORD[sub_flip_bits[0]]; \
    if (sub_flip_bits[1] != sub_flip_bits[0]) WORD[sub_flip_bits[1]] = ~WORD[sub_flip_bits[1]]; \
    PATH.u_ram.g_model.memory_q[INDEX] = WORD; \
    if (flips > 1) REF.u_ram.g_model.memory_q[INDEX] = WORD; \
    done = 1'b1; \
  end

`define SUB_FLIP_REG(PATH, REF, WORD) \
  if (PATH == REF) begin \
    WORD = PATH; \
    WORD[sub_flip_bits[0]] = ~WORD[sub_flip_bits[0]]; \
    if (sub_flip_bits[1] != sub_flip_bits[0]) WORD[sub_flip_bits[1]] = ~WORD[sub_flip_bits[1]]; \
    force PATH = WORD; \
    if (flips > 1) force REF = WORD; \
    #1 release PATH; \
    release REF; \
    done = 1'b1; \
  end

// Flips one or two bits of one qword code in the payload word that TARGET names, only where that
// word holds an entry that will still be consumed and equals the lockstep copy. A double flip
// goes into both bridges, so that they hold back or send the same bad word and stay in step.
task automatic sub_payload_flip(input int unsigned target, input int unsigned flips,
                                output bit done);
  int index;
  done = 1'b0;
  case (target)
    0: begin
      sub_pick_bits(SUB_HDR_W, flips);
      index = sub_behind_head(u_sub.u_req.u_aw_queue.fetch_q.ptr, u_sub.u_req.aw_wr_q,
                              AXI_OUTSTANDING, xorshift(rng_upset));
      `SUB_FLIP_RAM(u_sub.u_req.u_aw_queue.u_queue, u_sub_ref.u_req.u_aw_queue.u_queue, sub_hdr_word,
                    index)
    end
    1: begin
      sub_pick_bits(SUB_HDR_W, flips);
      if (u_sub.u_req.u_aw_queue.fetch_ready && !u_sub.u_req.u_aw_queue.u_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_req.u_aw_queue.u_queue.u_ram.g_model.rd_data_q,
                      u_sub_ref.u_req.u_aw_queue.u_queue.u_ram.g_model.rd_data_q, sub_hdr_word)
    end
    2: begin
      sub_pick_bits(SUB_HDR_W, flips);
      if (u_sub.u_req.u_aw_queue.fetch_ready && u_sub.u_req.u_aw_queue.u_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_req.u_aw_queue.u_queue.bypass_code_q,
                      u_sub_ref.u_req.u_aw_queue.u_queue.bypass_code_q, sub_hdr_word)
    end
    3: begin
      sub_pick_bits(SUB_HDR_W, flips);
      index = sub_behind_head(u_sub.u_req.u_ar_queue.fetch_q.ptr, u_sub.u_req.ar_wr_q,
                              AXI_OUTSTANDING, xorshift(rng_upset));
      `SUB_FLIP_RAM(u_sub.u_req.u_ar_queue.u_queue, u_sub_ref.u_req.u_ar_queue.u_queue, sub_hdr_word,
                    index)
    end
    4: begin
      sub_pick_bits(SUB_HDR_W, flips);
      if (u_sub.u_req.u_ar_queue.fetch_ready && !u_sub.u_req.u_ar_queue.u_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_req.u_ar_queue.u_queue.u_ram.g_model.rd_data_q,
                      u_sub_ref.u_req.u_ar_queue.u_queue.u_ram.g_model.rd_data_q, sub_hdr_word)
    end
    5: begin
      sub_pick_bits(SUB_HDR_W, flips);
      if (u_sub.u_req.u_ar_queue.fetch_ready && u_sub.u_req.u_ar_queue.u_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_req.u_ar_queue.u_queue.bypass_code_q,
                      u_sub_ref.u_req.u_ar_queue.u_queue.bypass_code_q, sub_hdr_word)
    end
    6: begin
      sub_pick_bits(SUB_W_W, flips);
      index = sub_behind_head(u_sub.u_req.u_w_queue.fetch_q.ptr, u_sub.u_req.w_wr_q,
                              INGRESS_DEPTH, xorshift(rng_upset));
      `SUB_FLIP_RAM(u_sub.u_req.u_w_queue.u_queue, u_sub_ref.u_req.u_w_queue.u_queue, sub_w_word,
                    index)
    end
    7: begin
      sub_pick_bits(SUB_W_W, flips);
      if (u_sub.u_req.u_w_queue.fetch_ready && !u_sub.u_req.u_w_queue.u_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_req.u_w_queue.u_queue.u_ram.g_model.rd_data_q,
                      u_sub_ref.u_req.u_w_queue.u_queue.u_ram.g_model.rd_data_q, sub_w_word)
    end
    8: begin
      sub_pick_bits(SUB_W_W, flips);
      if (u_sub.u_req.u_w_queue.fetch_ready && u_sub.u_req.u_w_queue.u_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_req.u_w_queue.u_queue.bypass_code_q,
                      u_sub_ref.u_req.u_w_queue.u_queue.bypass_code_q, sub_w_word)
    end
    9: begin
      sub_pick_bits(SUB_W_W, flips);
      index = sub_behind_head(u_sub.u_rsp.in_rd_q, u_sub.u_rsp.in_wr_q, 2, xorshift(rng_upset));
      `SUB_FLIP_RAM(u_sub.u_rsp.u_in_queue, u_sub_ref.u_rsp.u_in_queue, sub_w_word, index)
    end
    10: begin
      sub_pick_bits(SUB_W_W, flips);
      if (u_sub.u_rsp.in_rd_q != u_sub.u_rsp.in_wr_q && !u_sub.u_rsp.u_in_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_rsp.u_in_queue.u_ram.g_model.rd_data_q,
                      u_sub_ref.u_rsp.u_in_queue.u_ram.g_model.rd_data_q, sub_w_word)
    end
    11: begin
      sub_pick_bits(SUB_W_W, flips);
      if (u_sub.u_rsp.in_rd_q != u_sub.u_rsp.in_wr_q && u_sub.u_rsp.u_in_queue.bypass_q)
        `SUB_FLIP_REG(u_sub.u_rsp.u_in_queue.bypass_code_q,
                      u_sub_ref.u_rsp.u_in_queue.bypass_code_q, sub_w_word)
    end
    default: begin
      sub_pick_bits(BEAT_CODE_W, flips);
      if (u_sub.s_axi_rvalid && !u_sub.s_axi_rready)
        `SUB_FLIP_REG(u_sub.u_rsp.r_code_q, u_sub_ref.u_rsp.r_code_q, sub_r_word)
    end
  endcase
endtask

// single flips under traffic, each corrected and counted before the next
task automatic run_sub_payload();
  int unsigned order[SUB_PAYLOAD_TARGETS];
  int unsigned corrected_before;
  bit done;
  sub_flips_allowed = 1;
  gen_target = 1_000_000;
  gen_count = 0;
  gen_enable = 1'b1;
  for (int round = 0; round < SUB_PAYLOAD_ROUNDS; round++) begin
    for (int k = 0; k < SUB_PAYLOAD_TARGETS; k++) order[k] = k;
    for (int k = SUB_PAYLOAD_TARGETS - 1; k > 0; k--) begin
      int unsigned other, held;
      other = pick(rng_upset, k + 1);
      held = order[k];
      order[k] = order[other];
      order[other] = held;
    end
    for (int k = 0; k < SUB_PAYLOAD_TARGETS; k++) begin
      repeat (1 + pick(rng_upset, 24)) @(posedge clk);
      done = 1'b0;
      for (int w = 0; w < SUB_PAYLOAD_WAIT && !done; w++) begin
        @(negedge clk);
        corrected_before = sub_corrected_count;
        sub_payload_flip(order[k], 1, done);
      end
      if (!done) continue;
      sub_payload_hits[order[k]]++;
      sub_payload_flips++;
      for (int w = 0; w < SUB_CORRECT_TIMEOUT && sub_corrected_count == corrected_before; w++)
        @(posedge clk);
      @(posedge clk);
      if (sub_corrected_count != corrected_before + 1) begin
        fail($sformatf("flip %0d in payload target %0d gave %0d corrections", sub_payload_flips,
                       order[k], sub_corrected_count - corrected_before));
      end
    end
  end
  gen_enable = 1'b0;
  wait_quiet();
  sub_flips_allowed = 0;
  if (sub_corrected_count != sub_payload_flips || sub_uncorrectable_count != 0) begin
    fail($sformatf("%0d payload flips, %0d corrections and %0d uncorrectable words",
                   sub_payload_flips, sub_corrected_count, sub_uncorrectable_count));
  end
  foreach (sub_payload_hits[t]) begin
    if (sub_payload_hits[t] == 0) fail($sformatf("payload target %0d never hit", t));
  end
  if (sub_flipped_beats == 0 || sub_code_checks == 0) fail("no flipped request beat was checked");
  $display("payload case done at cycle %0d, %0d flips, %0d corrections, %0d flipped request beats",
           cycle, sub_payload_flips, sub_corrected_count, sub_flipped_beats);
  $display("flips per target: %p", sub_payload_hits);
endtask

// double flips end the session, and every transaction outstanding at the cut completes
task automatic run_sub_double();
  int unsigned targets[3] = '{6, 3, 10};
  int unsigned fail_before, loss_cycles;
  bit done;
  txn_c open[$];
  foreach (targets[n]) begin
    sub_flips_allowed = 2;
    gen_target = 1_000_000;
    gen_count = 0;
    gen_enable = 1'b1;
    wait_cycles(200);
    done = 1'b0;
    for (int w = 0; w < 20 * SUB_PAYLOAD_WAIT && !done; w++) begin
      @(negedge clk);
      sub_payload_flip(targets[n], 2, done);
    end

    if (!done) begin
      fail($sformatf("double flip target %0d never held a live word", targets[n]));
      gen_enable = 1'b0;
      continue;
    end
    loss_cycles = 0;
    while (!sub_loss && loss_cycles < SUB_CORRECT_TIMEOUT) begin
      @(posedge clk);
      loss_cycles++;
    end
    if (!sub_loss) fail($sformatf("double flip in target %0d raised no loss", targets[n]));
    @(posedge clk);
    if (sub_uncorrectable_count == 0) fail("double flip not counted as uncorrectable");
    gen_enable = 1'b0;
    open.delete();
    foreach (all_txns[k]) if (!all_txns[k].done) open.push_back(all_txns[k]);
    fail_before = checked_fail;
    pulse_cut(1'b0);
    wait_cycles(150);
    sub_flips_allowed = 0;
    fsm_link_up = 1'b1;
    wait_quiet();
    foreach (open[k]) if (!open[k].done) fail("transaction open at the cut never completed");
    if (checked_fail == fail_before) fail("no SLVERR completion after the loss");
    resync();
    $display("double flip in target %0d: loss after %0d cycles, %0d open at the cut, %0d SLVERR",
             targets[n], loss_cycles, open.size(), checked_fail - fail_before);
    sub_uncorrectable_count = 0;
  end
endtask
