module ptd_lane_tx_chk
  import ptd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input lane_tx_mode_e                             fsm_lt_mode,
    input logic          [PHY_LANES-1:0]             fsm_lt_lane_mask,
    input lane_tx_mode_e                             lt_fsm_mode,
    input logic          [   BEAT_W-1:0]             rt_lt_beat,
    input logic                                      rt_lt_last,
    input logic                                      lt_rt_ready,
    input logic          [PHY_LANES-1:0][LANE_W-1:0] phy_tx_data,
    input logic                                      phy_tx_valid
);

  logic flit_open_q;

  // flit open after the beats of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flit_open_q <= 1'b0;
    else if (lt_fsm_mode != LANE_TX_LINK) flit_open_q <= 1'b0;
    else if (lt_rt_ready) flit_open_q <= !rt_lt_last;
  end

  a_ready_in_link :
  assert property (@(posedge clk) disable iff (!rst_n) lt_rt_ready |-> lt_fsm_mode == LANE_TX_LINK)
  else $error("lane_tx: ready outside link mode");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) lt_rt_ready |-> !$isunknown(
      {rt_lt_beat, rt_lt_last}
  ))
  else $error("lane_tx: unknown beat taken");

  a_leave_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lt_fsm_mode
  ) == LANE_TX_LINK && lt_fsm_mode != LANE_TX_LINK |-> !flit_open_q)
  else $error("lane_tx: left link mode inside a flit");

  a_mode_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    lt_fsm_mode != LANE_TX_LINK && fsm_lt_mode != lt_fsm_mode |=> lt_fsm_mode == $past(
      fsm_lt_mode
  ))
  else $error("lane_tx: mode change not taken at once");

  a_mask_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lt_fsm_mode == LANE_TX_LINK |-> $stable(
      fsm_lt_lane_mask
  ))
  else $error("lane_tx: lane mask changed in link mode");

  a_mask_enough :
  assert property (@(posedge clk) disable iff (!rst_n) lt_fsm_mode == LANE_TX_LINK |-> $countones(
      fsm_lt_lane_mask
  ) >= DATA_LANES)
  else $error("lane_tx: fewer than sixteen lanes in link mode");

  a_valid_on :
  assert property (@(posedge clk) disable iff (!rst_n) lt_fsm_mode != LANE_TX_OFF |=> phy_tx_valid)
  else $error("lane_tx: valid low while lanes are on");

  a_valid_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    lt_fsm_mode == LANE_TX_OFF |=> !phy_tx_valid && phy_tx_data == '0)
  else $error("lane_tx: lanes driven while off");

endmodule

bind ptd_lane_tx ptd_lane_tx_chk u_lane_tx_chk (
    .clk             (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n           (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .fsm_lt_mode     (fsm_lt_mode),
    .fsm_lt_lane_mask(fsm_lt_lane_mask),
    .lt_fsm_mode     (lt_fsm_mode),
    .rt_lt_beat      (rt_lt_beat),
    .rt_lt_last      (rt_lt_last),
    .lt_rt_ready     (lt_rt_ready),
    .phy_tx_data     (phy_tx_data),
    .phy_tx_valid    (phy_tx_valid)
);
