module ptd_flit_unpacker
  import ptd_pkg::*;
(
    input  logic                                               clk,
    input  ptd_pkg::rst_tree_t                                 rst_n,
    // retry receiver
    input  beat_code_t                                         rr_up_payload,
    input  logic                                               rr_up_valid,
    input  logic               [FLIT_BEAT_W-1:0]               rr_up_beat_idx,
    // receive buffers
    output logic               [     NUM_VC-1:0]               up_vb_write,
    output rx_entry_t                                          up_vb_entry,
    input  logic               [     NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed,
    // credit report for the transmit header
    output logic               [       VC_W-1:0]               cr_rt_vc,
    output logic               [   CREDIT_W-1:0]               cr_rt_count,
    input  logic                                               rt_cr_sent,
    // control
    input  logic                                               fsm_cut,
    input  logic                                               fsm_link_up,
    output logic                                               up_reg_corrected,
    output logic                                               up_fsm_loss,
    output logic                                               up_reg_mismatch
);

  localparam int unsigned LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int unsigned BEAT_SLOT_W = $clog2(QWORDS_PER_BEAT);

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_DATA,
    PARSE_FLAG
  } parse_e;

  // fields of the open segment, the header qword without its valid and reserved bits
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic                  kind;
    logic                  flags;
    logic [BYTE_CNT_W-1:0] last_bytes;
    logic [SEG_LEN_W-1:0]  len;
    logic                  eop;
    logic                  sop;
    logic [VC_W-1:0]       vc;
  } open_seg_t;

  typedef struct packed {
    logic                   halt;
    parse_e                 phase;
    logic [BEAT_SLOT_W-1:0] slot;
    logic [SEG_LEN_W-1:0]   beats_left;
    open_seg_t              seg;
  } parse_state_t;

  typedef struct packed {
    logic                   valid;
    logic [FLIT_BEAT_W-1:0] beat_idx;
  } input_state_t;

  // what the parse reads of the corrected copy of one qword
  typedef struct packed {
    logic      corrected;
    logic      uncorrectable;
    logic      nonzero;
    open_seg_t seg;
  } qword_fields_t;

  typedef qword_fields_t [QWORDS_PER_BEAT-1:0] beat_fields_t;

  // verilator lint_off UNUSEDSIGNAL // the valid and reserved bits are not kept
  function automatic open_seg_t open_fields(seg_hdr_t header);
    open_seg_t fields;
    fields.id         = header.id;
    fields.kind       = header.kind;
    fields.flags      = header.flags;
    fields.last_bytes = header.last_bytes;
    fields.len        = header.len;
    fields.eop        = header.eop;
    fields.sop        = header.sop;
    fields.vc         = header.vc;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam parse_state_t PARSE_RESET = '{
      halt: 1'b0,
      phase: PARSE_HEADER,
      slot: '0,
      beats_left: '0,
      seg: '0
  };

  beat_code_t                                          in_payload_q;
  input_state_t                                        in_state_q;
  input_state_t                                        in_state_d;
  logic                                                in_valid_q;
  logic         [    FLIT_BEAT_W-1:0]                  in_beat_idx_q;
  logic         [QWORDS_PER_BEAT-1:0]                  lane_valid;
  logic         [QWORDS_PER_BEAT-1:0][    QWORD_W-1:0] lane_copy;
  beat_fields_t                                        fields_d;
  logic         [QWORDS_PER_BEAT-1:0]                  decode_valid_d;
  logic         [QWORDS_PER_BEAT-1:0]                  decode_valid_q;
  beat_fields_t                                        decode_fields_q;
  beat_code_t                                          decode_payload_q;
  logic         [                2:0]                  decode_valid_mismatch;
  logic         [                2:0]                  decode_fields_mismatch;

  logic                                                halt_q;
  logic                                                halt_d;
  parse_e                                              phase_q;
  parse_e                                              phase_d;
  logic         [    BEAT_SLOT_W-1:0]                  slot_q;
  logic         [    BEAT_SLOT_W-1:0]                  slot_d;
  logic         [      SEG_LEN_W-1:0]                  beats_left_q;
  logic         [      SEG_LEN_W-1:0]                  beats_left_d;
  open_seg_t                                           seg_q;
  open_seg_t                                           seg_d;
  parse_state_t                                        parse_q;
  parse_state_t                                        parse_d;
  beat_code_t                                          assembly_q;
  beat_code_t                                          assembly_d;
  logic                                                header_corrected;
  logic                                                complete;
  logic         [QWORDS_PER_BEAT-1:0]                  lane_header;
  logic         [QWORDS_PER_BEAT-1:0]                  lane_open;
  logic         [QWORDS_PER_BEAT-1:0]                  lane_data;
  logic         [QWORDS_PER_BEAT-1:0]                  lane_flag;
  logic         [QWORDS_PER_BEAT-1:0]                  lane_complete;
  logic         [QWORDS_PER_BEAT-1:0][BEAT_SLOT_W-1:0] lane_slot;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic         [                1:0]                  complete_count;
  logic                                                header_bad;
  // verilator lint_on UNUSEDSIGNAL
  beat_code_t                                          complete_data;
  qword_code_t                                         complete_flag;
  rx_tag_t                                             complete_tag;
  logic         [           VC_W-1:0]                  complete_vc;
  logic         [         NUM_VC-1:0]                  write_q;
  logic         [         NUM_VC-1:0]                  write_d;
  rx_tag_t                                             tag_q;
  beat_code_t                                          entry_data_q;
  qword_code_t                                         entry_flag_q;
  logic         [                2:0]                  in_mismatch;
  logic         [                2:0]                  parse_mismatch;
  logic         [                2:0]                  write_mismatch;
  logic         [                2:0]                  tag_mismatch;
  logic                                                cr_reg_mismatch;

  // input register
  always_comb begin
    in_state_d.valid    = rr_up_valid && !fsm_cut;
    in_state_d.beat_idx = rr_up_valid ? rr_up_beat_idx : in_beat_idx_q;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(input_state_t))
  ) u_in_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (in_state_d),
      .q       (in_state_q),
      .mismatch(in_mismatch)
  );

  assign in_valid_q    = in_state_q.valid;
  assign in_beat_idx_q = in_state_q.beat_idx;

  always_ff @(posedge clk) begin
    if (rr_up_valid) begin
      in_payload_q <= rr_up_payload;
    end
  end

  always_comb begin
    lane_valid = {QWORDS_PER_BEAT{in_valid_q}};
    if (in_beat_idx_q == FLIT_BEAT_W'(LAST_BEAT)) begin
      lane_valid[QWORDS_PER_BEAT-1] = 1'b0;
    end
  end

  // decode stage, the code words go on unchanged
  for (genvar lane = 0; lane < QWORDS_PER_BEAT; lane++) begin : g_decode
    ptd_secded_dec u_dec (
        .code  (in_payload_q[lane]),
        .data  (lane_copy[lane]),
        .single(fields_d[lane].corrected),
        .double(fields_d[lane].uncorrectable)
    );

    assign fields_d[lane].nonzero = lane_copy[lane] != '0;
    assign fields_d[lane].seg     = open_fields(seg_hdr_t'(lane_copy[lane]));
  end

  // decode stage registers
  assign decode_valid_d = lane_valid & {QWORDS_PER_BEAT{!fsm_cut}};

  ptd_tmr_reg #(
      .WIDTH(QWORDS_PER_BEAT)
  ) u_decode_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (decode_valid_d),
      .q       (decode_valid_q),
      .mismatch(decode_valid_mismatch)
  );

  // the decoded fields are outside the code, so they are voted
  ptd_tmr_reg #(
      .WIDTH($bits(beat_fields_t))
  ) u_decode_fields (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (in_valid_q),
      .d       (fields_d),
      .q       (decode_fields_q),
      .mismatch(decode_fields_mismatch)
  );

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      decode_payload_q <= in_payload_q;
    end
  end

  // qword roles
  // Only the phase, the slot, the halt bit and two segment flags pass from qword to qword. The segment
  // fields, the beat count and the code words are chosen from the roles afterwards, which is exact
  // because an entry needs four qwords after the previous one, so a beat holds at most one completion
  // and one header, and the header comes after the completion.
  always_comb begin
    parse_e                   phase;
    logic   [BEAT_SLOT_W-1:0] slot;
    logic                     halt;
    logic                     last;
    logic                     flags;
    halt          = halt_q;
    phase         = phase_q;
    slot          = slot_q;
    last          = beats_left_q == SEG_LEN_W'(1);
    flags         = seg_q.flags;
    lane_header   = '0;
    lane_open     = '0;
    lane_data     = '0;
    lane_flag     = '0;
    lane_complete = '0;
    lane_slot     = '0;
    for (int lane = 0; lane < QWORDS_PER_BEAT; lane++) begin
      lane_slot[lane] = slot;
      if (decode_valid_q[lane] && !halt) begin
        unique case (phase)
          PARSE_HEADER: begin
            lane_header[lane] = 1'b1;
            // an uncorrectable header leaves the segment boundaries unknown, so parsing stops until the cut
            if (decode_fields_q[lane].uncorrectable) begin
              halt = 1'b1;
            end else if (decode_fields_q[lane].nonzero) begin
              lane_open[lane] = 1'b1;
              phase = PARSE_DATA;
              slot = '0;
              last = decode_fields_q[lane].seg.len == SEG_LEN_W'(1);
              flags = decode_fields_q[lane].seg.flags;
            end
          end
          PARSE_DATA: begin
            lane_data[lane] = 1'b1;
            if (slot == BEAT_SLOT_W'(QWORDS_PER_BEAT - 1)) begin
              if (flags) begin
                phase = PARSE_FLAG;
              end else begin
                lane_complete[lane] = 1'b1;
                phase = last ? PARSE_HEADER : PARSE_DATA;
              end
            end
            slot = slot + BEAT_SLOT_W'(1);
          end
          PARSE_FLAG: begin
            lane_flag[lane] = 1'b1;
            lane_complete[lane] = 1'b1;
            phase = last ? PARSE_HEADER : PARSE_DATA;
          end
          default: phase = PARSE_HEADER;
        endcase
      end
    end
    halt_d  = halt;
    phase_d = phase;
    slot_d  = slot;
  end

  // segment state, header events and the completed entry, from the roles
  always_comb begin
    flag_qword_t implied;
    logic        completed;
    complete         = |lane_complete;
    complete_count   = '0;
    header_corrected = 1'b0;
    header_bad       = 1'b0;
    seg_d            = seg_q;
    beats_left_d     = beats_left_q - SEG_LEN_W'(complete);
    for (int lane = 0; lane < QWORDS_PER_BEAT; lane++) begin
      complete_count = complete_count + 2'(lane_complete[lane]);
      if (lane_header[lane] && !decode_fields_q[lane].uncorrectable) begin
        header_corrected = header_corrected || decode_fields_q[lane].corrected;
      end
      if (lane_open[lane]) begin
        seg_d = decode_fields_q[lane].seg;
        beats_left_d = decode_fields_q[lane].seg.len;
        header_bad = header_bad || seg_d.len == '0 || seg_d.len > SEG_LEN_W'(MAX_SEG_BEATS);
      end
    end

    complete_vc   = seg_q.vc;
    implied       = '0;
    implied.strb  = '1;
    implied.resp  = RESP_OKAY;
    implied.last  = seg_q.eop && beats_left_q == SEG_LEN_W'(1);
    complete_flag = {ptd_secded_pkg::check_bits(implied), implied};
    for (int lane = 0; lane < QWORDS_PER_BEAT; lane++) begin
      if (lane_flag[lane]) begin
        complete_flag = decode_payload_q[lane];
      end
    end

    complete_tag.sop        = seg_q.sop && beats_left_q == seg_q.len;
    complete_tag.eop        = seg_q.eop && beats_left_q == SEG_LEN_W'(1);
    complete_tag.last_bytes = seg_q.last_bytes;
    complete_tag.kind       = seg_q.kind;
    complete_tag.id         = seg_q.id;
    complete_tag.abort      = 1'b0;

    // data qwords after the completion start the next entry
    assembly_d              = assembly_q;
    complete_data           = assembly_q;
    completed               = 1'b0;
    for (int lane = 0; lane < QWORDS_PER_BEAT; lane++) begin
      if (lane_data[lane]) begin
        assembly_d[lane_slot[lane]] = decode_payload_q[lane];
        if (!completed) begin
          complete_data[lane_slot[lane]] = decode_payload_q[lane];
        end
      end
      completed = completed || lane_complete[lane];
    end
  end

  always_comb begin
    parse_d.halt       = halt_d;
    parse_d.phase      = phase_d;
    parse_d.slot       = slot_d;
    parse_d.beats_left = beats_left_d;
    parse_d.seg        = seg_d;
    if (fsm_cut) begin
      parse_d.halt       = 1'b0;
      parse_d.phase      = PARSE_HEADER;
      parse_d.slot       = '0;
      parse_d.beats_left = '0;
      parse_d.seg        = parse_q.seg;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(parse_state_t)),
      .RESET(PARSE_RESET)
  ) u_parse (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (parse_d),
      .q       (parse_q),
      .mismatch(parse_mismatch)
  );

  assign halt_q       = parse_q.halt;
  assign seg_q        = parse_q.seg;
  assign phase_q      = parse_q.phase;
  assign slot_q       = parse_q.slot;
  assign beats_left_q = parse_q.beats_left;

  always_ff @(posedge clk) begin
    if (decode_valid_q[0]) begin
      assembly_q <= assembly_d;
    end
  end

  // entry register
  always_comb begin
    write_d = '0;
    if (complete && !fsm_cut) begin
      write_d[complete_vc] = 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(NUM_VC)
  ) u_write (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (write_d),
      .q       (write_q),
      .mismatch(write_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(rx_tag_t))
  ) u_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (complete),
      .d       (complete_tag),
      .q       (tag_q),
      .mismatch(tag_mismatch)
  );

  always_ff @(posedge clk) begin
    if (complete) begin
      entry_data_q <= complete_data;
      entry_flag_q <= complete_flag;
    end
  end

  // tag code from the voted tag
  always_comb begin
    up_vb_entry           = '0;
    up_vb_entry.data      = entry_data_q;
    up_vb_entry.flag      = entry_flag_q;
    up_vb_entry.tag.check = ptd_secded_pkg::check_bits(QWORD_W'(tag_q));
    up_vb_entry.tag.tag   = tag_q;
  end

  // the entry completing at the cut goes with the partial segment, so a buffer never sees a write in the cut cycle
  assign up_vb_write = write_q & {NUM_VC{!fsm_cut}};

  // header decode events
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      up_reg_corrected <= 1'b0;
    end else begin
      up_reg_corrected <= header_corrected;
    end
  end

  // the loss request holds until the cut
  assign up_fsm_loss = halt_q;

  ptd_credit_report u_credit_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .vb_up_freed    (vb_up_freed),
      .cr_rt_vc       (cr_rt_vc),
      .cr_rt_count    (cr_rt_count),
      .rt_cr_sent     (rt_cr_sent),
      .fsm_cut        (fsm_cut),
      .fsm_link_up    (fsm_link_up),
      .cr_reg_mismatch(cr_reg_mismatch)
  );

  assign up_reg_mismatch = |{
    in_mismatch,
    decode_valid_mismatch,
    decode_fields_mismatch,
    parse_mismatch,
    write_mismatch,
    tag_mismatch,
    cr_reg_mismatch
  };

endmodule
