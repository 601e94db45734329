module ptd_tx_arbiter_chk
  import ptd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input txc_offer_t [   NUM_VC-1:0]                br_ta_offer,
    input logic       [   NUM_VC-1:0]                ta_br_grant,
    input logic       [   NUM_VC-1:0][SEG_LEN_W-1:0] ta_br_grant_len,
    input seg_desc_t                                 ta_pk_desc,
    input logic                                      ta_pk_valid,
    input logic                                      pk_ta_ready,
    input logic                                      fsm_cut,
    input logic       [   NUM_VC-1:0][ CREDIT_W-1:0] available,
    input logic       [SEG_LEN_W-1:0]                max_seg,
    input logic       [   NUM_VC-1:0]                seg_ready,
    input logic       [          1:0]                queue_count_q,
    input logic       [     VC_W-1:0]                last_vc_q,
    input logic       [   NUM_VC-1:0][  SEG_LEN_W:0] deficit_q,
    input logic                                      live_q,
    input logic       [     VC_W-1:0]                grant_vc,
    input seg_desc_t                                 grant_desc
);

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset
  logic [SEG_LEN_W-1:0]                granted_len;
  logic [SEG_LEN_W-1:0]                granted_held;
  logic                                granted_eop_held;
  logic [   NUM_VC-1:0][SEG_LEN_W-1:0] rule_len;
  logic [   NUM_VC-1:0]                rule_ready;
  logic                                rule_any;
  logic [     VC_W-1:0]                rule_vc;
  logic [     VC_W-1:0]                rule_first;
  logic [SEG_LEN_W+1:0]                turn_beats;
  logic [SEG_LEN_W+1:0]                turn_beats_d;

  assign granted_len      = ta_br_grant_len[grant_vc];
  assign granted_held     = br_ta_offer[grant_vc].held;
  assign granted_eop_held = br_ta_offer[grant_vc].eop_held;

  // segment rule in its plain form
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      rule_len[vc] = br_ta_offer[vc].held;
      if (rule_len[vc] > max_seg) begin
        rule_len[vc] = max_seg;
      end
      if (CREDIT_W'(rule_len[vc]) > available[vc]) begin
        rule_len[vc] = SEG_LEN_W'(available[vc]);
      end
      rule_ready[vc] = rule_len[vc] != '0;
    end
  end

  // first ready channel from the head of the turn order
  assign rule_first = live_q ? last_vc_q : last_vc_q + VC_W'(1);

  always_comb begin
    logic [VC_W-1:0] candidate;
    rule_any = 1'b0;
    rule_vc  = '0;
    for (int step = 0; step < NUM_VC; step++) begin
      candidate = rule_first + VC_W'(step);
      if (!rule_any && seg_ready[candidate]) begin
        rule_any = 1'b1;
        rule_vc  = candidate;
      end
    end
  end

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ta_br_grant))
  else $error("arbiter: more than one grant in a cycle");

  grant_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> granted_len != '0 && granted_len <= max_seg && granted_len <= granted_held)
  else $error("arbiter: grant length outside 1..min(max, held)");

  grant_credited :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> CREDIT_W'(granted_len) <= available[grant_vc])
  else $error("arbiter: grant beyond the available credits");

  grant_longest :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> granted_len == max_seg || CREDIT_W'(granted_len) == available[grant_vc]
        || granted_len == granted_held)
  else $error("arbiter: segment shorter than the held beats, the credits and the maximum allow");

  grant_channel :
  assert property (@(posedge clk) disable iff (!rst_n) |ta_br_grant |-> ta_br_grant[grant_vc])
  else $error("arbiter: descriptor channel differs from the grant");

  grant_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> rule_any && grant_vc == rule_vc)
  else $error("arbiter: grant to vc %0d out of deficit round-robin order", grant_vc);

  // beats granted in the current turn
  always_comb begin
    turn_beats_d = turn_beats;
    if (|ta_br_grant) begin
      turn_beats_d = (live_q && grant_vc == last_vc_q ? turn_beats : '0) + (SEG_LEN_W + 2)'(granted_len);
    end
    if (fsm_cut) begin
      turn_beats_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_beats <= '0;
    end else begin
      turn_beats <= turn_beats_d;
    end
  end

  turn_length :
  assert property (@(posedge clk) disable iff (!rst_n) turn_beats <= (SEG_LEN_W + 2)'(2 * MAX_SEG_BEATS - 1))
  else $error("arbiter: a turn of %0d beats, more than two maximum segments less one", turn_beats);

  live_turn :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> $signed(deficit_q[last_vc_q]) > 0)
  else $error("arbiter: live turn of vc %0d without a positive deficit", last_vc_q);

  live_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant && !fsm_cut |=> live_q == ($signed(
      deficit_q[last_vc_q]
  ) > 0))
  else $error("arbiter: turn kept or passed against the deficit of vc %0d", last_vc_q);

  cut_clears :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_cut |=> !live_q && deficit_q == '0)
  else $error("arbiter: deficits not cleared at the cut");

  grant_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> grant_desc.len == granted_len
        && grant_desc.eop == (granted_eop_held && granted_len == granted_held))
  else $error("arbiter: descriptor length or eop differs from the grant");

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    length_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      ta_br_grant[vc] |-> ta_br_grant_len[vc] == rule_len[vc])
    else $error("arbiter: grant length of vc %0d differs from min(held, available, max)", vc);

    ready_rule :
    assert property (@(posedge clk) disable iff (!rst_n) seg_ready[vc] == rule_ready[vc])
    else $error("arbiter: readiness of vc %0d differs from the segment rule", vc);

    deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        deficit_q[vc]
    ) >= $signed(
        (SEG_LEN_W + 1)'(1 - int'(MAX_SEG_BEATS))
    ) && $signed(
        deficit_q[vc]
    ) <= $signed(
        (SEG_LEN_W + 1)'(MAX_SEG_BEATS)
    ))
    else $error("arbiter: deficit of vc %0d outside -7..8", vc);

    deficit_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(live_q && last_vc_q == VC_W'(vc)) |-> $signed(
        deficit_q[vc]
    ) <= 0)
    else $error("arbiter: positive deficit on vc %0d outside its turn", vc);

    credit_positive :
    assert property (@(posedge clk) disable iff (!rst_n) available[vc] <= CREDIT_W'(RX_DEPTH))
    else $error("arbiter: consumed credits passed the reported count on vc %0d", vc);
  end

  no_grant_at_cut :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_cut |-> ta_br_grant == '0)
  else $error("arbiter: grant in the cut cycle");

  no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|seg_ready) && queue_count_q < 2'd2 && !fsm_cut |-> |ta_br_grant)
  else $error("arbiter: a channel with held and credited beats was not granted");

  desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ta_pk_valid && !pk_ta_ready && !fsm_cut |=> ta_pk_valid && $stable(
      ta_pk_desc
  ))
  else $error("arbiter: descriptor changed or dropped while not taken");

  desc_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    ta_pk_valid |-> ta_pk_desc.len != '0 && ta_pk_desc.len <= SEG_LEN_W'(MAX_SEG_BEATS))
  else $error("arbiter: descriptor length outside 1..8");

  // cover points
  c_segment_beats_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(1));

  c_segment_beats_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(2));

  c_segment_beats_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(3));

  c_segment_beats_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(4));

  c_segment_beats_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(5));

  c_segment_beats_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(6));

  c_segment_beats_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(7));

  c_segment_beats_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_pk_valid && pk_ta_ready && ta_pk_desc.len == SEG_LEN_W'(8));

  // a channel with data waiting and no credit left
  c_credits_exhausted_vc0 :
  cover property (@(posedge clk) disable iff (!rst_n) br_ta_offer[0].held != '0 && available[0] == '0);

  c_credits_exhausted_vc1 :
  cover property (@(posedge clk) disable iff (!rst_n) br_ta_offer[1].held != '0 && available[1] == '0);

  c_credits_exhausted_vc2 :
  cover property (@(posedge clk) disable iff (!rst_n) br_ta_offer[2].held != '0 && available[2] == '0);

  c_credits_exhausted_vc3 :
  cover property (@(posedge clk) disable iff (!rst_n) br_ta_offer[3].held != '0 && available[3] == '0);

endmodule

bind ptd_tx_arbiter ptd_tx_arbiter_chk u_chk (
    .clk            (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n          (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .br_ta_offer    (br_ta_offer),
    .ta_br_grant    (ta_br_grant),
    .ta_br_grant_len(ta_br_grant_len),
    .ta_pk_desc     (ta_pk_desc),
    .ta_pk_valid    (ta_pk_valid),
    .pk_ta_ready    (pk_ta_ready),
    .fsm_cut        (fsm_cut),
    .available      (available),
    .max_seg        (max_seg),
    .seg_ready      (seg_ready),
    .queue_count_q  (queue_count_q),
    .last_vc_q      (last_vc_q),
    .deficit_q      (deficit_q),
    .live_q         (live_q),
    .grant_vc       (grant_vc),
    .grant_desc     (grant_desc)
);
