module ptd_flit_unpacker
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // retry receiver
  input  logic [BEAT_W-1:0]          rr_up_payload,
  input  logic                       rr_up_valid,
  input  logic [FLIT_BEAT_W-1:0]     rr_up_beat_idx,
  // receive buffers
  output logic       [NUM_VC-1:0]    up_vb_write,
  output rx_entry_t                  up_vb_entry,
  input  logic [NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed,
  // credit report for the transmit header
  output logic [VC_W-1:0]            cr_rt_vc,
  output logic [CREDIT_W-1:0]        cr_rt_count,
  input  logic                       rt_cr_sent,
  // control
  input  logic                       fsm_cut,
  input  logic                       fsm_link_up
);
endmodule
