module ptd_tx_arbiter
  import ptd_pkg::*;
(
    input  logic                                              clk,
    input  ptd_pkg::rst_tree_t                                rst_n,
    // bridges
    input  txc_offer_t         [   NUM_VC-1:0]                br_ta_offer,
    output logic               [   NUM_VC-1:0]                ta_br_grant,
    output logic               [   NUM_VC-1:0][SEG_LEN_W-1:0] ta_br_grant_len,
    // credits from the peer
    input  logic                                              rr_ta_credit_valid,
    input  logic               [     VC_W-1:0]                rr_ta_credit_vc,
    input  logic               [ CREDIT_W-1:0]                rr_ta_credit_count,
    // packer
    output seg_desc_t                                         ta_pk_desc,
    output logic                                              ta_pk_valid,
    input  logic                                              pk_ta_ready,
    // control
    input  logic                                              fsm_cut,
    input  logic               [SEG_LEN_W-1:0]                reg_ta_max_seg,
    output logic                                              ta_reg_mismatch
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned DEFICIT_W = SEG_LEN_W + 1;
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = DEFICIT_W'(1 - int'(MAX_SEG_BEATS));

  logic      [     NUM_VC-1:0][ CREDIT_W-1:0] consumed_q;
  logic      [     NUM_VC-1:0][ CREDIT_W-1:0] consumed_d;
  logic      [     NUM_VC-1:0][ CREDIT_W-1:0] reported_q;
  logic      [     NUM_VC-1:0][ CREDIT_W-1:0] reported_d;
  logic      [     NUM_VC-1:0][ CREDIT_W-1:0] available;
  logic      [  SEG_LEN_W-1:0]                max_seg;
  logic      [     NUM_VC-1:0][SEG_LEN_W-1:0] seg_limit;
  logic      [     NUM_VC-1:0]                seg_full;
  logic      [     NUM_VC-1:0][SEG_LEN_W-1:0] seg_len;
  logic      [     NUM_VC-1:0]                seg_ready;
  seg_desc_t [     NUM_VC-1:0]                seg_desc;
  logic      [       VC_W-1:0]                last_vc_q;
  logic      [     NUM_VC-1:0][DEFICIT_W-1:0] deficit_q;
  logic      [     NUM_VC-1:0][DEFICIT_W-1:0] deficit_d;
  logic      [     NUM_VC-1:0][DEFICIT_W-1:0] budget;
  logic      [     NUM_VC-1:0][DEFICIT_W-1:0] remainder;
  logic      [     NUM_VC-1:0]                limit_keep;
  logic      [     NUM_VC-1:0]                held_keep;
  logic      [     NUM_VC-1:0]                keep;
  logic                                       keep_turn;
  logic                                       live_q;
  logic                                       live_d;
  logic      [     NUM_VC-1:0][     VC_W-1:0] rotation;
  logic      [     NUM_VC-1:0][   NUM_VC-1:0] ahead;
  logic      [     NUM_VC-1:0]                grant_pick;
  logic                                       grant_en;
  logic                                       grant_any;
  logic      [       VC_W-1:0]                grant_vc;
  seg_desc_t                                  grant_desc;
  seg_desc_t [QUEUE_DEPTH-1:0]                queue_q;
  seg_desc_t [QUEUE_DEPTH-1:0]                queue_d;
  logic      [            1:0]                queue_count_q;
  logic      [            1:0]                queue_count_d;
  logic                                       queue_pop;
  logic                                       queue_push;
  logic      [            2:0]                last_vc_mismatch;
  logic      [            2:0]                deficit_mismatch;
  logic      [            2:0]                live_mismatch;
  logic      [            2:0]                consumed_mismatch;
  logic      [            2:0]                reported_mismatch;
  logic      [            2:0]                queue_count_mismatch;
  logic      [            2:0]                queue_mismatch;

  // register value clamped to 1..8
  always_comb begin
    max_seg = reg_ta_max_seg;
    if (reg_ta_max_seg == '0) begin
      max_seg = SEG_LEN_W'(1);
    end else if (reg_ta_max_seg > SEG_LEN_W'(MAX_SEG_BEATS)) begin
      max_seg = SEG_LEN_W'(MAX_SEG_BEATS);
    end
  end

  // segment limit per channel
  // The limit min(max, available) is formed from flops only, so the offer, which arrives late from
  // the bridge, meets a single 4-bit compare and a mux on its way to the segment length.
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      available[vc] = reported_q[vc] - consumed_q[vc];
      seg_limit[vc] = max_seg;
      if (available[vc] < CREDIT_W'(max_seg)) begin
        seg_limit[vc] = SEG_LEN_W'(available[vc]);
      end
    end
  end

  // segment length and readiness per channel
  // A channel is ready on any held and credited beat, so a paused source never keeps its beats back.
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      seg_full[vc]  = br_ta_offer[vc].held >= seg_limit[vc];
      seg_len[vc]   = seg_full[vc] ? seg_limit[vc] : br_ta_offer[vc].held;
      seg_ready[vc] = (br_ta_offer[vc].held != '0) && (seg_limit[vc] != '0);
    end
  end

  // descriptor per channel
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      logic [MAX_SEG_BEATS-1:0] len_mask;
      len_mask                = (MAX_SEG_BEATS'(1) << seg_len[vc]) - MAX_SEG_BEATS'(1);
      seg_desc[vc].vc         = VC_W'(vc);
      seg_desc[vc].len        = seg_len[vc];
      seg_desc[vc].sop        = br_ta_offer[vc].sop;
      seg_desc[vc].eop        = br_ta_offer[vc].eop_held && br_ta_offer[vc].held <= seg_limit[vc];
      seg_desc[vc].flags      = |(br_ta_offer[vc].flag_mask & len_mask);
      seg_desc[vc].last_bytes = br_ta_offer[vc].last_bytes;
      seg_desc[vc].kind       = br_ta_offer[vc].kind;
      seg_desc[vc].id         = br_ta_offer[vc].id;
    end
  end

  // deficit round robin by beats
  // The channel granted last keeps the head of the order while its turn is live, otherwise the order
  // starts after it. Both come from flops, so the pick stays one-hot without a priority chain.
  assign grant_en = (queue_count_q < 2'(QUEUE_DEPTH)) && !fsm_cut;

  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      rotation[vc] = VC_W'(vc) - last_vc_q - VC_W'(!live_q);
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int other = 0; other < NUM_VC; other++) begin
        ahead[vc][other] = rotation[other] < rotation[vc];
      end
      grant_pick[vc] = seg_ready[vc] && ((seg_ready & ahead[vc]) == '0);
    end
  end

  always_comb begin
    grant_desc = '0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      grant_desc = grant_desc | (seg_desc[vc] & {$bits(seg_desc_t) {grant_pick[vc]}});
    end
  end

  assign grant_any       = (grant_pick != '0) && grant_en;
  assign grant_vc        = grant_desc.vc;
  assign ta_br_grant     = grant_en ? grant_pick : '0;
  assign ta_br_grant_len = seg_len;

  ptd_tmr_reg #(
      .WIDTH(VC_W)
  ) u_last_vc (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (grant_any),
      .d       (grant_vc),
      .q       (last_vc_q),
      .mismatch(last_vc_mismatch)
  );

  // beats left in the turn
  // The budget and its compare against the credit limit come from flops. Only the compare of the held
  // count meets the late offer, and it steers the turn flops, never the grant.
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      budget[vc] = deficit_q[vc];
      if (!(live_q && last_vc_q == VC_W'(vc))) begin
        budget[vc] = deficit_q[vc] + DEFICIT_W'(max_seg);
      end
      limit_keep[vc] = $signed({1'b0, seg_limit[vc]}) < $signed(budget[vc]);
      held_keep[vc] = $signed({1'b0, br_ta_offer[vc].held}) < $signed(budget[vc]);
      keep[vc] = seg_full[vc] ? limit_keep[vc] : held_keep[vc];
      remainder[vc] = budget[vc] - DEFICIT_W'(seg_len[vc]);
    end
  end

  assign keep_turn = |(grant_pick & keep);

  // A remainder is never below min(deficit, 1 - max_seg), so this clamp to the floor never acts.
  always_comb begin
    deficit_d = deficit_q;
    live_d = live_q;
    if (grant_any) begin
      live_d = keep_turn;
      if (live_q) begin
        deficit_d[last_vc_q] = '0;
      end
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (grant_pick[vc]) begin
          deficit_d[vc] = remainder[vc];
          if ($signed(remainder[vc]) < DEFICIT_FLOOR) begin
            deficit_d[vc] = DEFICIT_FLOOR;
          end
        end
      end
    end
    if (fsm_cut) begin
      deficit_d = '0;
      live_d = 1'b0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(NUM_VC * DEFICIT_W)
  ) u_deficit (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (grant_any || fsm_cut),
      .d       (deficit_d),
      .q       (deficit_q),
      .mismatch(deficit_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_live (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (grant_any || fsm_cut),
      .d       (live_d),
      .q       (live_q),
      .mismatch(live_mismatch)
  );

  // cumulative credit counters
  always_comb begin
    consumed_d = consumed_q;
    reported_d = reported_q;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (ta_br_grant[vc]) begin
        consumed_d[vc] = consumed_q[vc] + CREDIT_W'(seg_len[vc]);
      end
    end
    if (rr_ta_credit_valid) begin
      reported_d[rr_ta_credit_vc] = rr_ta_credit_count;
    end
    if (fsm_cut) begin
      consumed_d = '0;
      reported_d = '0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(NUM_VC * CREDIT_W)
  ) u_consumed (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (consumed_d),
      .q       (consumed_q),
      .mismatch(consumed_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(NUM_VC * CREDIT_W)
  ) u_reported (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (reported_d),
      .q       (reported_q),
      .mismatch(reported_mismatch)
  );

  // descriptor queue
  assign ta_pk_valid = queue_count_q != '0;
  assign ta_pk_desc  = queue_q[0];
  assign queue_pop   = ta_pk_valid && pk_ta_ready;
  assign queue_push  = grant_any;

  always_comb begin
    queue_count_d = queue_count_q + 2'(queue_push) - 2'(queue_pop);
    if (fsm_cut) begin
      queue_count_d = '0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(2)
  ) u_queue_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (queue_count_d),
      .q       (queue_count_q),
      .mismatch(queue_count_mismatch)
  );

  always_comb begin
    queue_d = queue_q;
    if (queue_pop) begin
      queue_d[0] = queue_q[1];
    end
    if (queue_push) begin
      if (queue_count_q == 2'd0 || (queue_count_q == 2'd1 && queue_pop)) begin
        queue_d[0] = grant_desc;
      end else begin
        queue_d[1] = grant_desc;
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH(QUEUE_DEPTH * $bits(seg_desc_t))
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (queue_pop || queue_push),
      .d       (queue_d),
      .q       (queue_q),
      .mismatch(queue_mismatch)
  );

  assign ta_reg_mismatch = |{
    last_vc_mismatch, deficit_mismatch, live_mismatch, consumed_mismatch, reported_mismatch, queue_count_mismatch, queue_mismatch
  };

endmodule
