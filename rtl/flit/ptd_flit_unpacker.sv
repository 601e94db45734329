module ptd_flit_unpacker
  import ptd_pkg::*;
(
    input  logic                                       clk,
    input  ptd_pkg::rst_tree_t                                       rst_n,
    // retry receiver
    input  beat_code_t                                 rr_up_payload,
    input  logic                                       rr_up_valid,
    input  logic       [FLIT_BEAT_W-1:0]               rr_up_beat_idx,
    // receive buffers
    output logic       [     NUM_VC-1:0]               up_vb_write,
    output rx_entry_t                                  up_vb_entry,
    input  logic       [     NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed,
    // credit report for the transmit header
    output logic       [       VC_W-1:0]               cr_rt_vc,
    output logic       [   CREDIT_W-1:0]               cr_rt_count,
    input  logic                                       rt_cr_sent,
    // control
    input  logic                                       fsm_cut,
    input  logic                                       fsm_link_up,
    output logic                                       up_reg_corrected,
    output logic                                       up_fsm_loss,
    output logic                                       up_reg_mismatch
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

  beat_code_t                                      in_payload_q;
  input_state_t                                    in_state_q;
  input_state_t                                    in_state_d;
  logic                                            in_valid_q;
  logic         [    FLIT_BEAT_W-1:0]              in_beat_idx_q;
  logic         [QWORDS_PER_BEAT-1:0]              lane_valid;
  logic         [QWORDS_PER_BEAT-1:0][QWORD_W-1:0] lane_copy;
  logic         [QWORDS_PER_BEAT-1:0]              lane_single;
  logic         [QWORDS_PER_BEAT-1:0]              lane_double;

  logic                                            halt_q;
  logic                                            halt_d;
  parse_e                                          phase_q;
  parse_e                                          phase_d;
  logic         [    BEAT_SLOT_W-1:0]              slot_q;
  logic         [    BEAT_SLOT_W-1:0]              slot_d;
  logic         [      SEG_LEN_W-1:0]              beats_left_q;
  logic         [      SEG_LEN_W-1:0]              beats_left_d;
  open_seg_t                                       seg_q;
  open_seg_t                                       seg_d;
  parse_state_t                                    parse_q;
  parse_state_t                                    parse_d;
  beat_code_t                                      assembly_q;
  beat_code_t                                      assembly_d;
  logic                                            header_corrected;
  logic                                            complete;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic         [                1:0]              complete_count;
  logic                                            header_bad;
  // verilator lint_on UNUSEDSIGNAL
  beat_code_t                                      complete_data;
  qword_code_t                                     complete_flag;
  rx_tag_t                                         complete_tag;
  logic         [           VC_W-1:0]              complete_vc;
  logic         [         NUM_VC-1:0]              write_q;
  logic         [         NUM_VC-1:0]              write_d;
  rx_tag_t                                         tag_q;
  beat_code_t                                      entry_data_q;
  qword_code_t                                     entry_flag_q;
  logic         [                2:0]              in_mismatch;
  logic         [                2:0]              parse_mismatch;
  logic         [                2:0]              write_mismatch;
  logic         [                2:0]              tag_mismatch;
  logic                                            cr_reg_mismatch;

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

  // decoded copies for the header and padding tests, the code words go on unchanged
  for (genvar lane = 0; lane < QWORDS_PER_BEAT; lane++) begin : g_decode
    ptd_secded_dec u_dec (
        .code  (in_payload_q[lane]),
        .data  (lane_copy[lane]),
        .single(lane_single[lane]),
        .double(lane_double[lane])
    );
  end

  // an entry needs four qwords after the previous one, so at most one completes per beat and it uses the
  // segment fields held at the start of the cycle
  always_comb begin
    flag_qword_t implied;
    halt_d                  = halt_q;
    phase_d                 = phase_q;
    slot_d                  = slot_q;
    beats_left_d            = beats_left_q;
    seg_d                   = seg_q;
    assembly_d              = assembly_q;
    header_corrected        = 1'b0;
    complete                = 1'b0;
    complete_count          = '0;
    header_bad              = 1'b0;
    complete_vc             = seg_q.vc;
    complete_data           = '0;
    implied                 = '0;
    implied.strb            = '1;
    implied.resp            = RESP_OKAY;
    implied.last            = seg_q.eop && beats_left_q == SEG_LEN_W'(1);
    complete_flag           = {ptd_secded_pkg::check_bits(implied), implied};

    complete_tag.sop        = seg_q.sop && beats_left_q == seg_q.len;
    complete_tag.eop        = seg_q.eop && beats_left_q == SEG_LEN_W'(1);
    complete_tag.last_bytes = seg_q.last_bytes;
    complete_tag.kind       = seg_q.kind;
    complete_tag.id         = seg_q.id;
    complete_tag.abort      = 1'b0;

    for (int lane = 0; lane < QWORDS_PER_BEAT; lane++) begin
      if (lane_valid[lane] && !halt_d) begin
        unique case (phase_d)
          PARSE_HEADER: begin
            // an uncorrectable header leaves the segment boundaries unknown, so parsing stops until the cut
            if (lane_double[lane]) begin
              halt_d = 1'b1;
            end else begin
              header_corrected = header_corrected || lane_single[lane];
              if (lane_copy[lane] != '0) begin
                seg_d = open_fields(seg_hdr_t'(lane_copy[lane]));
                header_bad = header_bad || seg_d.len == '0 || seg_d.len > SEG_LEN_W'(MAX_SEG_BEATS);
                beats_left_d = seg_d.len;
                slot_d = '0;
                phase_d = PARSE_DATA;
              end
            end
          end
          PARSE_DATA: begin
            assembly_d[slot_d] = in_payload_q[lane];
            if (slot_d == BEAT_SLOT_W'(QWORDS_PER_BEAT - 1)) begin
              if (seg_d.flags) begin
                phase_d = PARSE_FLAG;
              end else begin
                complete       = 1'b1;
                complete_count = complete_count + 2'd1;
                beats_left_d   = beats_left_d - SEG_LEN_W'(1);
                phase_d        = (beats_left_d == '0) ? PARSE_HEADER : PARSE_DATA;
                complete_data  = assembly_d;
              end
            end
            slot_d = slot_d + BEAT_SLOT_W'(1);
          end
          PARSE_FLAG: begin
            complete       = 1'b1;
            complete_count = complete_count + 2'd1;
            complete_flag  = in_payload_q[lane];
            complete_data  = assembly_d;
            beats_left_d   = beats_left_d - SEG_LEN_W'(1);
            phase_d        = (beats_left_d == '0) ? PARSE_HEADER : PARSE_DATA;
          end
          default: phase_d = PARSE_HEADER;
        endcase
      end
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
    if (in_valid_q) begin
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

  assign up_reg_mismatch = |{in_mismatch, parse_mismatch, write_mismatch, tag_mismatch, cr_reg_mismatch};

endmodule
