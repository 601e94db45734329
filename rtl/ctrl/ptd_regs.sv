module ptd_regs
  import ptd_pkg::*;
#(
  parameter bit BUILD_S4 = 1'b0
) (
  input  logic                        clk,
  input  logic                        rst_n,
  // apb
  input  logic                        apb_psel,
  input  logic                        apb_penable,
  input  logic                        apb_pwrite,
  input  logic [APB_ADDR_W-1:0]       apb_paddr,
  input  logic [APB_DATA_W-1:0]       apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]     apb_pstrb,
  output logic [APB_DATA_W-1:0]       apb_prdata,
  output logic                        apb_pready,
  output logic                        apb_pslverr,
  // control
  output logic                        reg_enable,
  output logic                        reg_retrain,
  output logic                        reg_scrub_en,
  output logic [TIMER_W-1:0]          reg_watchdog,
  output logic [TIMER_W-1:0]          reg_nak_timeout,
  output logic [TIMER_W-1:0]          reg_replay_timeout,
  output logic [SEG_LEN_W-1:0]        reg_max_seg,
  // status
  input  link_state_e                 fsm_reg_state,
  input  logic                        fsm_reg_session,
  input  logic [PHY_LANES-1:0]        fsm_reg_tx_mask,
  input  logic [PHY_LANES-1:0]        fsm_reg_rx_mask,
  input  logic [ATTEMPT_W-1:0]        fsm_reg_attempt,
  // events
  input  logic [NUM_COUNTERS-1:0]     ev_reg_count,
  input  logic [NUM_ERR-1:0]          ev_reg_err,
  output logic                        irq
);
endmodule
