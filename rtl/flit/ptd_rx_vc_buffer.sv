module ptd_rx_vc_buffer
  import ptd_pkg::*;
#(
  parameter bit STREAM = 1'b1
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // unpacker
  input  logic                       up_vb_write,
  input  rx_entry_t                  up_vb_entry,
  output logic [CREDIT_W-1:0]        vb_up_freed,
  // bridge
  output rx_entry_t                  vb_br_entry,
  output logic                       vb_br_valid,
  input  logic                       br_vb_ready,
  // control
  input  logic                       fsm_cut,
  output logic                       vb_reg_corrected,
  output logic                       vb_reg_uncorrectable
);
endmodule
