module ptd_retry_rx
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // lane receiver
  input  logic [BEAT_W-1:0]          lr_rr_beat,
  input  logic                       lr_rr_valid,
  input  logic [FLIT_BEAT_W-1:0]     lr_rr_beat_idx,
  // unpacker
  output logic [BEAT_W-1:0]          rr_up_payload,
  output logic                       rr_up_valid,
  output logic [FLIT_BEAT_W-1:0]     rr_up_beat_idx,
  // retry transmitter
  output logic                       rr_rt_ack_valid,
  output logic [SEQ_W-1:0]           rr_rt_ack,
  output logic                       rr_rt_nak,
  output logic [SEQ_W-1:0]           rr_rt_tx_ack,
  output logic                       rr_rt_tx_nak,
  input  logic                       rt_rr_nak_sent,
  // arbiter credits
  output logic                       rr_ta_credit_valid,
  output logic [VC_W-1:0]            rr_ta_credit_vc,
  output logic [CREDIT_W-1:0]        rr_ta_credit_count,
  // link state machine
  input  logic                       fsm_rr_accept_en,
  input  logic                       fsm_cut,
  output logic                       rr_fsm_good_flit,
  output logic                       rr_fsm_crc_error,
  // registers
  input  logic [TIMER_W-1:0]         reg_rr_nak_timeout,
  output logic                       rr_reg_crc_error,
  output logic                       rr_reg_nak_sent,
  output logic                       rr_reg_flit_received
);
endmodule
