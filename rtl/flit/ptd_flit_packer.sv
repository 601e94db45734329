module ptd_flit_packer
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // arbiter
  input  seg_desc_t                  ta_pk_desc,
  input  logic                       ta_pk_valid,
  output logic                       pk_ta_ready,
  // bridges
  input  txc_beat_t  [NUM_VC-1:0]    br_pk_beat,
  output logic       [NUM_VC-1:0]    pk_br_pop,
  // retry transmitter
  output logic                       pk_rt_avail,
  input  logic                       rt_pk_take,
  input  logic [FLIT_BEAT_W-1:0]     rt_pk_beat_idx,
  output logic [BEAT_W-1:0]          pk_rt_payload,
  // control
  input  logic                       fsm_cut
);
endmodule
