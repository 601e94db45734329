module ptd_lane_rx
  import ptd_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic          [PHY_LANES-1:0][LANE_W-1:0] phy_rx_data,
  input  logic                                  phy_rx_valid,
  input  lane_rx_mode_e                         fsm_lr_mode,
  input  logic          [PHY_LANES-1:0]         fsm_lr_lane_mask,
  output logic                                  lr_fsm_test_done,
  output logic          [PHY_LANES-1:0]         lr_fsm_good_mask,
  output logic                                  lr_fsm_deskew_done,
  output logic          [BEAT_W-1:0]            lr_rr_beat,
  output logic                                  lr_rr_valid,
  output logic          [FLIT_BEAT_W-1:0]       lr_rr_beat_idx
);
endmodule
