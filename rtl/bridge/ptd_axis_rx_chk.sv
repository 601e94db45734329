module ptd_axis_rx_chk
  import ptd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  vb_br_valid,
    input logic                  br_vb_ready,
    input logic [    BEAT_W-1:0] m_axis_tdata,
    input logic [BEAT_BYTES-1:0] m_axis_tkeep,
    input logic                  m_axis_tlast,
    input logic                  m_axis_tuser,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  br_reg_corrected,
    input logic                  out_valid_q,
    input logic                  skid_valid_q
);

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset

  // output stream rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("ptd_axis_rx: TVALID dropped before TREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ))
  else $error("ptd_axis_rx: output beat changed before TREADY");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep)
  else $error("ptd_axis_rx: partial TKEEP before TLAST");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tkeep != '0 |-> m_axis_tkeep[0] &&
      ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0))
  else $error("ptd_axis_rx: TKEEP not a run from byte 0");

  // an empty beat is an error beat, and an error flag is carried only by a last beat
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tkeep == '0 |-> m_axis_tuser && m_axis_tdata == '0)
  else $error("ptd_axis_rx: empty beat without the error flag or with data");

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tuser |-> m_axis_tlast)
  else $error("ptd_axis_rx: error flag on a beat that is not last");

  // a correction is counted with the beat that leaves
  assert property (@(posedge clk) disable iff (!rst_n) br_reg_corrected |-> $past(
      m_axis_tvalid && m_axis_tready
  ))
  else $error("ptd_axis_rx: correction counted without an output beat");

  // skid buffer
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q)
  else $error("ptd_axis_rx: skid entry with an empty output register");

  assert property (@(posedge clk) disable iff (!rst_n) br_vb_ready == !skid_valid_q)
  else $error("ptd_axis_rx: ready not from the skid flop");

  // receive buffer side is first-word-fall-through
  assert property (@(posedge clk) disable iff (!rst_n) vb_br_valid && br_vb_ready |-> !skid_valid_q)
  else $error("ptd_axis_rx: entry taken into a full skid buffer");

  // verilator lint_on SYNCASYNCNET

  // cover points
  c_stream_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

bind ptd_axis_rx ptd_axis_rx_chk u_chk (
    .clk             (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n           (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .vb_br_valid     (vb_br_valid),
    .br_vb_ready     (br_vb_ready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tkeep    (m_axis_tkeep),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .br_reg_corrected(br_reg_corrected),
    .out_valid_q     (out_valid_q),
    .skid_valid_q    (skid_valid_q)
);
