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
      rule_ready[vc] = rule_len[vc] != '0 && (rule_len[vc] == max_seg
          || (br_ta_offer[vc].eop_held && rule_len[vc] == br_ta_offer[vc].held)
          || CREDIT_W'(rule_len[vc]) == available[vc]);
    end
  end

  // first ready channel after the last grant
  always_comb begin
    logic [VC_W-1:0] candidate;
    rule_any = 1'b0;
    rule_vc  = '0;
    for (int step = 1; step <= NUM_VC; step++) begin
      candidate = last_vc_q + VC_W'(step);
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

  grant_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> granted_len == max_seg || CREDIT_W'(granted_len) == available[grant_vc]
        || (granted_eop_held && granted_len == granted_held))
  else $error("arbiter: segment granted before it is whole");

  grant_channel :
  assert property (@(posedge clk) disable iff (!rst_n) |ta_br_grant |-> ta_br_grant[grant_vc])
  else $error("arbiter: descriptor channel differs from the grant");

  grant_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ta_br_grant |-> rule_any && grant_vc == rule_vc)
  else $error("arbiter: grant to vc %0d out of round-robin order", grant_vc);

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
  else $error("arbiter: a whole credited segment was not granted");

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

endmodule

bind ptd_tx_arbiter ptd_tx_arbiter_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n.voted_n),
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
    .grant_vc       (grant_vc),
    .grant_desc     (grant_desc)
);
