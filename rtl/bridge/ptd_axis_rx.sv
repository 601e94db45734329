module ptd_axis_rx
  import ptd_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  // receive buffer
  input  rx_entry_t                  vb_br_entry,
  input  logic                       vb_br_valid,
  output logic                       br_vb_ready,
  // stream output
  output logic [BEAT_W-1:0]          m_axis_tdata,
  output logic [BEAT_BYTES-1:0]      m_axis_tkeep,
  output logic                       m_axis_tlast,
  output logic                       m_axis_tuser,
  output logic                       m_axis_tvalid,
  input  logic                       m_axis_tready
);
endmodule
