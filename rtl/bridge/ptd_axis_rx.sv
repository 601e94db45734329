module ptd_axis_rx
  import ptd_pkg::*;
(
    input  logic                                clk,
    input  ptd_pkg::rst_tree_t                  rst_n,
    // receive buffer
    // verilator lint_off UNUSEDSIGNAL // a stream needs no flag, kind or id
    input  rx_entry_t                           vb_br_entry,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                vb_br_valid,
    output logic                                br_vb_ready,
    // stream output
    output logic               [    BEAT_W-1:0] m_axis_tdata,
    output logic               [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                                m_axis_tlast,
    output logic                                m_axis_tuser,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic                                br_reg_corrected,
    output logic                                br_reg_loss,
    output logic                                br_reg_mismatch
);

  typedef struct packed {
    beat_code_t   data;
    rx_tag_code_t tag;
    logic         last;
    logic         user;
    logic         empty;
  } out_beat_t;

  typedef struct packed {
    beat_code_t   data;
    rx_tag_code_t tag;
  } payload_t;

  // an empty beat is the error beat, with TKEEP and TDATA zero
  typedef struct packed {
    logic last;
    logic user;
    logic empty;
  } side_t;

  // drop to the next start of packet, and an uncorrectable qword in the open packet
  typedef struct packed {
    logic drop;
    logic bad;
  } packet_t;

  out_beat_t                                    entry_beat;
  // verilator lint_off UNUSEDSIGNAL // control reads only part of the tag
  logic      [        QWORD_W-1:0]              entry_tag_word;
  logic                                         entry_tag_single;
  logic                                         entry_tag_double;
  rx_tag_t                                      entry_tag;
  // verilator lint_on UNUSEDSIGNAL
  payload_t                                     out_payload_q;
  payload_t                                     skid_payload_q;
  side_t                                        out_side_q;
  side_t                                        skid_side_q;
  side_t                                        out_side_next;
  logic                                         out_valid_q;
  logic                                         skid_valid_q;
  logic                                         entry_take;
  logic                                         entry_emit;
  logic                                         entry_load;
  logic                                         entry_loss;
  packet_t                                      packet_q;
  packet_t                                      packet_d;
  logic                                         out_free;
  logic                                         out_load;
  logic                                         skid_load;
  logic                                         valid_en;
  logic      [                2:0]              valid_mismatch;
  logic      [                2:0]              out_side_mismatch;
  logic      [                2:0]              skid_side_mismatch;
  logic      [                2:0]              packet_mismatch;

  // output decode
  logic      [QWORDS_PER_BEAT-1:0][QWORD_W-1:0] out_data;
  // verilator lint_off UNUSEDSIGNAL // the pins need only the kept bytes of the tag
  rx_tag_t                                      out_tag;
  logic      [        QWORD_W-1:0]              out_tag_word;
  logic      [  QWORDS_PER_BEAT:0]              out_double;
  // verilator lint_on UNUSEDSIGNAL
  logic      [  QWORDS_PER_BEAT:0]              out_single;
  logic      [     BEAT_BYTES-1:0]              out_keep;

  // entry tag for control
  // An upset of the tag code after the buffer's read check is corrected here before the packet rules
  // read the fields. A double error found by the buffer arrives as tag_bad.
  ptd_secded_dec u_tag_dec (
      .code  ({vb_br_entry.tag.check, QWORD_W'(vb_br_entry.tag.tag)}),
      .data  (entry_tag_word),
      .single(entry_tag_single),
      .double(entry_tag_double)
  );

  assign entry_tag = entry_tag_word[$bits(rx_tag_t)-1:0];

  // entry to beat
  always_comb begin
    entry_beat.data  = vb_br_entry.data;
    entry_beat.tag   = vb_br_entry.tag;
    entry_beat.last  = entry_tag.eop;
    entry_beat.user  = entry_tag.eop && (packet_q.bad || vb_br_entry.data_bad);
    entry_beat.empty = 1'b0;
    entry_emit       = 1'b1;
    entry_loss       = vb_br_entry.data_bad;
    packet_d.drop    = 1'b0;
    packet_d.bad     = !entry_tag.eop && (packet_q.bad || vb_br_entry.data_bad);

    // a bad tag may hide an end or a start, so the beat becomes an error beat and the rest of its packet is
    // dropped
    if (vb_br_entry.tag_bad) begin
      entry_loss    = 1'b1;
      packet_d.drop = 1'b1;
      packet_d.bad  = 1'b0;
    end else if (packet_q.drop && !entry_tag.sop) begin
      entry_emit    = 1'b0;
      entry_loss    = 1'b0;
      packet_d.drop = !entry_tag.abort;
      packet_d.bad  = 1'b0;
    end else if (entry_tag.abort) begin
      entry_loss   = 1'b0;
      packet_d.bad = 1'b0;
    end

    // the error beat carries zero codes, which decode to zero without an error
    if (vb_br_entry.tag_bad || (entry_tag.abort && entry_emit)) begin
      entry_beat.data  = '0;
      entry_beat.tag   = '0;
      entry_beat.last  = 1'b1;
      entry_beat.user  = 1'b1;
      entry_beat.empty = 1'b1;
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

  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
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

  // tlast, tuser and the empty mark beside the coded payload
  assign out_side_next = skid_valid_q ? skid_side_q : {entry_beat.last, entry_beat.user, entry_beat.empty};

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
      .d       ({entry_beat.last, entry_beat.user, entry_beat.empty}),
      .q       (skid_side_q),
      .mismatch(skid_side_mismatch)
  );

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_payload_q <= skid_valid_q ? skid_payload_q : {entry_beat.data, entry_beat.tag};
    end
    if (skid_load) begin
      skid_payload_q <= {entry_beat.data, entry_beat.tag};
    end
  end

  // output decode
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_out_dec
    ptd_secded_dec u_dec (
        .code  (out_payload_q.data[q]),
        .data  (out_data[q]),
        .single(out_single[q]),
        .double(out_double[q])
    );
  end

  ptd_secded_dec u_out_tag_dec (
      .code  ({out_payload_q.tag.check, QWORD_W'(out_payload_q.tag.tag)}),
      .data  (out_tag_word),
      .single(out_single[QWORDS_PER_BEAT]),
      .double(out_double[QWORDS_PER_BEAT])
  );

  assign out_tag = out_tag_word[$bits(rx_tag_t)-1:0];

  always_comb begin
    out_keep = '1;
    if (out_side_q.empty) begin
      out_keep = '0;
    end else if (out_side_q.last) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        out_keep[b] = BYTE_CNT_W'(b) <= out_tag.last_bytes;
      end
    end
  end

  // a correction is counted once, when its beat leaves
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      br_reg_corrected <= 1'b0;
    end else begin
      br_reg_corrected <= out_valid_q && m_axis_tready && (|out_single);
    end
  end

  assign m_axis_tdata = out_data;
  assign m_axis_tkeep = out_keep;
  assign m_axis_tlast = out_side_q.last;
  assign m_axis_tuser = out_side_q.user;
  assign m_axis_tvalid = out_valid_q;

  assign br_reg_mismatch = |{valid_mismatch, out_side_mismatch, skid_side_mismatch, packet_mismatch};

endmodule
