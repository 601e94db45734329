module ptd_link_fsm
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // lane adapter
  output lane_tx_mode_e              fsm_lt_mode,
  output logic [PHY_LANES-1:0]       fsm_lt_lane_mask,
  input  lane_tx_mode_e              lt_fsm_mode,
  output lane_rx_mode_e              fsm_lr_mode,
  output logic [PHY_LANES-1:0]       fsm_lr_lane_mask,
  input  logic                       lr_fsm_test_done,
  input  logic [PHY_LANES-1:0]       lr_fsm_good_mask,
  input  logic                       lr_fsm_deskew_done,
  // retry units
  input  logic                       rr_fsm_good_flit,
  input  logic                       rr_fsm_crc_error,
  input  logic                       rt_fsm_outstanding,
  input  logic                       rt_fsm_ack_advance,
  input  logic                       rt_fsm_loss,
  output logic                       fsm_rt_data_en,
  output logic                       fsm_rt_resume,
  output logic                       fsm_rr_accept_en,
  // session
  output logic                       fsm_cut,
  output logic                       fsm_link_up,
  output logic                       fsm_failed,
  // sideband engine (ports below are the designer's)
  // registers
  input  logic                       reg_enable,
  input  logic                       reg_retrain,
  input  logic [TIMER_W-1:0]         reg_watchdog,
  output link_state_e                fsm_reg_state,
  output logic                       fsm_reg_session,
  output logic [PHY_LANES-1:0]       fsm_reg_tx_mask,
  output logic [PHY_LANES-1:0]       fsm_reg_rx_mask,
  output logic [ATTEMPT_W-1:0]       fsm_reg_attempt,
  output logic                       fsm_reg_retrain,
  output logic                       fsm_reg_lane_repair,
  output logic                       fsm_reg_train_attempt,
  output logic [2:0]                 fsm_reg_tmr_mismatch,
  output logic                       fsm_reg_sb_error,
  output logic                       fsm_reg_loss,
  output logic                       fsm_reg_link_failed,
  output logic                       fsm_reg_link_up
);
endmodule
