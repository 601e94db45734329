module ptd_axis_tx
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // stream input
  input  logic [BEAT_W-1:0]          s_axis_tdata,
  input  logic [BEAT_BYTES-1:0]      s_axis_tkeep,
  input  logic                       s_axis_tlast,
  input  logic                       s_axis_tvalid,
  output logic                       s_axis_tready,
  // channel port
  output txc_offer_t                 br_ta_offer,
  output txc_beat_t                  br_pk_beat,
  input  logic                       ta_br_grant,
  input  logic [SEG_LEN_W-1:0]       ta_br_grant_len,
  input  logic                       pk_br_pop,
  // control
  input  logic                       fsm_cut,
  input  logic                       fsm_failed,
  output logic                       br_reg_keep_error
);
endmodule
