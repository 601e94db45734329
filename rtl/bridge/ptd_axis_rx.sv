module ptd_axis_rx
  import ptd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // receive buffer
    // verilator lint_off UNUSEDSIGNAL // a stream needs no flag, kind or id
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
    output logic                       br_reg_loss,
    output logic                       br_reg_mismatch
);

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  user;
  } out_beat_t;

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
  } payload_t;

  typedef struct packed {
    logic last;
    logic user;
  } side_t;

  // drop to the next start of packet, and an uncorrectable qword in the open packet
  typedef struct packed {
    logic drop;
    logic bad;
  } packet_t;

  out_beat_t       entry_beat;
  payload_t        out_payload_q;
  payload_t        skid_payload_q;
  side_t           out_side_q;
  side_t           skid_side_q;
  side_t           out_side_next;
  logic            out_valid_q;
  logic            skid_valid_q;
  logic            entry_take;
  logic            entry_emit;
  logic            entry_load;
  logic            entry_loss;
  packet_t         packet_q;
  packet_t         packet_d;
  logic            out_free;
  logic            out_load;
  logic            skid_load;
  logic            valid_en;
  logic      [2:0] valid_mismatch;
  logic      [2:0] out_side_mismatch;
  logic      [2:0] skid_side_mismatch;
  logic      [2:0] packet_mismatch;

  // entry to beat
  always_comb begin
    entry_beat.data = vb_br_entry.data;
    entry_beat.last = vb_br_entry.eop;
    entry_beat.user = vb_br_entry.eop && (packet_q.bad || vb_br_entry.data_bad);
    entry_beat.keep = '1;
    if (vb_br_entry.eop) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        entry_beat.keep[b] = BYTE_CNT_W'(b) <= vb_br_entry.last_bytes;
      end
    end
    entry_emit    = 1'b1;
    entry_loss    = vb_br_entry.data_bad;
    packet_d.drop = 1'b0;
    packet_d.bad  = !vb_br_entry.eop && (packet_q.bad || vb_br_entry.data_bad);

    // a bad tag may hide an end or a start, so the beat becomes an error beat and the rest of its packet is
    // dropped
    if (vb_br_entry.tag_bad) begin
      entry_loss    = 1'b1;
      packet_d.drop = 1'b1;
      packet_d.bad  = 1'b0;
    end else if (packet_q.drop && !vb_br_entry.sop) begin
      entry_emit    = 1'b0;
      entry_loss    = 1'b0;
      packet_d.drop = !vb_br_entry.abort;
      packet_d.bad  = 1'b0;
    end else if (vb_br_entry.abort) begin
      entry_loss   = 1'b0;
      packet_d.bad = 1'b0;
    end

    if (vb_br_entry.tag_bad || (vb_br_entry.abort && entry_emit)) begin
      entry_beat.data = '0;
      entry_beat.keep = '0;
      entry_beat.last = 1'b1;
      entry_beat.user = 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(packet_t))
  ) u_packet_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (entry_take),
      .d       (packet_d),
      .q       (packet_q),
      .mismatch(packet_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      br_reg_loss <= 1'b0;
    end else begin
      br_reg_loss <= entry_take && entry_loss;
    end
  end

  // skid buffer
  assign br_vb_ready = !skid_valid_q;
  assign entry_take = vb_br_valid && br_vb_ready;
  assign entry_load = entry_take && entry_emit;
  assign out_free = !out_valid_q || m_axis_tready;
  assign out_load = out_free && (skid_valid_q || entry_load);
  assign skid_load = !out_load && entry_load;
  assign valid_en = out_free || entry_load;

  ptd_tmr_reg #(
      .WIDTH(2)
  ) u_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (valid_en),
      .d       (out_free ? {skid_valid_q || entry_load, 1'b0} : {out_valid_q, 1'b1}),
      .q       ({out_valid_q, skid_valid_q}),
      .mismatch(valid_mismatch)
  );

  // tlast and tuser beside the plain payload
  assign out_side_next = skid_valid_q ? skid_side_q : {entry_beat.last, entry_beat.user};

  ptd_tmr_reg #(
      .WIDTH($bits(side_t))
  ) u_out_side_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (out_load),
      .d       (out_side_next),
      .q       (out_side_q),
      .mismatch(out_side_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(side_t))
  ) u_skid_side_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (skid_load),
      .d       ({entry_beat.last, entry_beat.user}),
      .q       (skid_side_q),
      .mismatch(skid_side_mismatch)
  );

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_payload_q <= skid_valid_q ? skid_payload_q : {entry_beat.data, entry_beat.keep};
    end
    if (skid_load) begin
      skid_payload_q <= {entry_beat.data, entry_beat.keep};
    end
  end

  assign m_axis_tdata = out_payload_q.data;
  assign m_axis_tkeep = out_payload_q.keep;
  assign m_axis_tlast = out_side_q.last;
  assign m_axis_tuser = out_side_q.user;
  assign m_axis_tvalid = out_valid_q;

  assign br_reg_mismatch = |{valid_mismatch, out_side_mismatch, skid_side_mismatch, packet_mismatch};

endmodule
