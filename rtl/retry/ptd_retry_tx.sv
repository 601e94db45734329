module ptd_retry_tx
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // packer
  input  logic                       pk_rt_avail,
  output logic                       rt_pk_take,
  output logic [FLIT_BEAT_W-1:0]     rt_pk_beat_idx,
  input  logic [BEAT_W-1:0]          pk_rt_payload,
  // lane transmitter
  output logic [BEAT_W-1:0]          rt_lt_beat,
  output logic                       rt_lt_last,
  input  logic                       lt_rt_ready,
  // retry receiver
  input  logic                       rr_rt_ack_valid,
  input  logic [SEQ_W-1:0]           rr_rt_ack,
  input  logic                       rr_rt_nak,
  input  logic [SEQ_W-1:0]           rr_rt_tx_ack,
  input  logic                       rr_rt_tx_nak,
  output logic                       rt_rr_nak_sent,
  // credit report
  input  logic [VC_W-1:0]            cr_rt_vc,
  input  logic [CREDIT_W-1:0]        cr_rt_count,
  output logic                       rt_cr_sent,
  // link state machine
  input  logic                       fsm_rt_data_en,
  input  logic                       fsm_rt_resume,
  input  logic                       fsm_cut,
  output logic                       rt_fsm_outstanding,
  output logic                       rt_fsm_ack_advance,
  output logic                       rt_fsm_loss,
  // registers
  input  logic [TIMER_W-1:0]         reg_rt_replay_timeout,
  input  logic                       reg_rt_scrub_en,
  output logic                       rt_reg_replay,
  output logic                       rt_reg_nak_received,
  output logic                       rt_reg_scrub_correct,
  output logic                       rt_reg_uncorrectable,
  output logic                       rt_reg_replay_correct,
  output logic                       rt_reg_flit_sent
);
endmodule
