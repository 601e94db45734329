module ptd_axis_rx
  import ptd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // receive buffer
    // verilator lint_off UNUSEDSIGNAL // a stream needs no flag, sop, kind or id
    input  rx_entry_t                  vb_br_entry,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       vb_br_valid,
    output logic                       br_vb_ready,
    // stream output
    output logic      [    BEAT_W-1:0] m_axis_tdata,
    output logic      [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic                       m_axis_tuser,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic                       br_reg_mismatch
);

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  user;
  } out_beat_t;

  out_beat_t entry_beat;
  out_beat_t out_q;
  out_beat_t skid_q;
  logic      out_valid_q;
  logic      skid_valid_q;
  logic      entry_take;
  logic      out_free;

  // entry to beat
  always_comb begin
    entry_beat.data = vb_br_entry.data;
    entry_beat.last = vb_br_entry.eop;
    entry_beat.user = 1'b0;
    entry_beat.keep = '1;
    if (vb_br_entry.eop) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        entry_beat.keep[b] = BYTE_CNT_W'(b) <= vb_br_entry.last_bytes;
      end
    end
    if (vb_br_entry.abort) begin
      entry_beat.data = '0;
      entry_beat.keep = '0;
      entry_beat.last = 1'b1;
      entry_beat.user = 1'b1;
    end
  end

  // skid buffer
  assign br_vb_ready = !skid_valid_q;
  assign entry_take = vb_br_valid && br_vb_ready;
  assign out_free = !out_valid_q || m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || entry_take;
      skid_valid_q <= 1'b0;
    end else if (entry_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && (skid_valid_q || entry_take)) begin
      out_q <= skid_valid_q ? skid_q : entry_beat;
    end else if (entry_take) begin
      skid_q <= entry_beat;
    end
  end

  assign m_axis_tdata = out_q.data;
  assign m_axis_tkeep = out_q.keep;
  assign m_axis_tlast = out_q.last;
  assign m_axis_tuser = out_q.user;
  assign m_axis_tvalid = out_valid_q;

  assign br_reg_mismatch = 1'b0;

endmodule
