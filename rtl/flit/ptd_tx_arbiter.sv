module ptd_tx_arbiter
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // bridges
  input  txc_offer_t [NUM_VC-1:0]    br_ta_offer,
  output logic       [NUM_VC-1:0]    ta_br_grant,
  output logic [SEG_LEN_W-1:0]       ta_br_grant_len,
  // credits from the peer
  input  logic                       rr_ta_credit_valid,
  input  logic [VC_W-1:0]            rr_ta_credit_vc,
  input  logic [CREDIT_W-1:0]        rr_ta_credit_count,
  // packer
  output seg_desc_t                  ta_pk_desc,
  output logic                       ta_pk_valid,
  input  logic                       pk_ta_ready,
  // control
  input  logic                       fsm_cut,
  input  logic [SEG_LEN_W-1:0]       reg_ta_max_seg
);
endmodule
