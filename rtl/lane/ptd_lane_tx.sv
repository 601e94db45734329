module ptd_lane_tx
  import ptd_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  lane_tx_mode_e                         fsm_lt_mode,
  input  logic          [PHY_LANES-1:0]         fsm_lt_lane_mask,
  output lane_tx_mode_e                         lt_fsm_mode,
  input  logic          [BEAT_W-1:0]            rt_lt_beat,
  input  logic                                  rt_lt_last,
  output logic                                  lt_rt_ready,
  output logic          [PHY_LANES-1:0][LANE_W-1:0] phy_tx_data,
  output logic                                  phy_tx_valid
);
endmodule
