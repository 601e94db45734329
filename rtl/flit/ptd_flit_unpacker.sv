module ptd_flit_unpacker
  import ptd_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // retry receiver
    input  logic      [     BEAT_W-1:0]               rr_up_payload,
    input  logic                                      rr_up_valid,
    input  logic      [FLIT_BEAT_W-1:0]               rr_up_beat_idx,
    // receive buffers
    output logic      [     NUM_VC-1:0]               up_vb_write,
    output rx_entry_t                                 up_vb_entry,
    input  logic      [     NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed,
    // credit report for the transmit header
    output logic      [       VC_W-1:0]               cr_rt_vc,
    output logic      [   CREDIT_W-1:0]               cr_rt_count,
    input  logic                                      rt_cr_sent,
    // control
    input  logic                                      fsm_cut,
    input  logic                                      fsm_link_up,
    output logic                                      up_reg_mismatch
);

  localparam int unsigned LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int unsigned BEAT_SLOT_W = $clog2(QWORDS_PER_BEAT);

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_DATA,
    PARSE_FLAG
  } parse_e;

  logic      [         BEAT_W-1:0]              in_payload_q;
  logic                                         in_valid_q;
  logic      [    FLIT_BEAT_W-1:0]              in_beat_idx_q;
  logic      [QWORDS_PER_BEAT-1:0]              lane_valid;

  parse_e                                       phase_q;
  parse_e                                       phase_d;
  logic      [    BEAT_SLOT_W-1:0]              slot_q;
  logic      [    BEAT_SLOT_W-1:0]              slot_d;
  logic      [      SEG_LEN_W-1:0]              beats_left_q;
  logic      [      SEG_LEN_W-1:0]              beats_left_d;
  seg_hdr_t                                     seg_q;
  seg_hdr_t                                     seg_d;
  logic      [QWORDS_PER_BEAT-1:0][QWORD_W-1:0] assembly_q;
  logic      [QWORDS_PER_BEAT-1:0][QWORD_W-1:0] assembly_d;
  logic                                         complete;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic      [                1:0]              complete_count;
  logic                                         header_bad;
  // verilator lint_on UNUSEDSIGNAL
  rx_entry_t                                    complete_entry;
  logic      [           VC_W-1:0]              complete_vc;
  logic      [         NUM_VC-1:0]              write_q;

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rr_up_valid && !fsm_cut;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_payload_q  <= '0;
      in_beat_idx_q <= '0;
    end else if (rr_up_valid) begin
      in_payload_q  <= rr_up_payload;
      in_beat_idx_q <= rr_up_beat_idx;
    end
  end

  always_comb begin
    lane_valid = {QWORDS_PER_BEAT{in_valid_q}};
    if (in_beat_idx_q == FLIT_BEAT_W'(LAST_BEAT)) begin
      lane_valid[QWORDS_PER_BEAT-1] = 1'b0;
    end
  end

  // an entry needs four qwords after the previous one, so at most one completes per beat and it uses the
  // segment fields held at the start of the cycle
  always_comb begin
    logic        [QWORD_W-1:0] qword;
    flag_qword_t               implied;
    phase_d                   = phase_q;
    slot_d                    = slot_q;
    beats_left_d              = beats_left_q;
    seg_d                     = seg_q;
    assembly_d                = assembly_q;
    complete                  = 1'b0;
    complete_count            = '0;
    header_bad                = 1'b0;
    complete_entry            = '0;
    complete_vc               = seg_q.vc;
    implied                   = '0;
    implied.strb              = '1;
    implied.resp              = RESP_OKAY;
    implied.last              = seg_q.eop && beats_left_q == SEG_LEN_W'(1);

    complete_entry.sop        = seg_q.sop && beats_left_q == seg_q.len;
    complete_entry.eop        = seg_q.eop && beats_left_q == SEG_LEN_W'(1);
    complete_entry.last_bytes = seg_q.last_bytes;
    complete_entry.kind       = seg_q.kind;
    complete_entry.id         = seg_q.id;
    complete_entry.abort      = 1'b0;
    complete_entry.flag       = implied;

    for (int lane = 0; lane < QWORDS_PER_BEAT; lane++) begin
      qword = in_payload_q[lane*QWORD_W+:QWORD_W];
      if (lane_valid[lane]) begin
        unique case (phase_d)
          PARSE_HEADER: begin
            if (qword != '0) begin
              seg_d        = seg_hdr_t'(qword);
              header_bad   = header_bad || seg_d.len == '0 || seg_d.len > SEG_LEN_W'(MAX_SEG_BEATS);
              beats_left_d = seg_d.len;
              slot_d       = '0;
              phase_d      = PARSE_DATA;
            end
          end
          PARSE_DATA: begin
            assembly_d[slot_d] = qword;
            if (slot_d == BEAT_SLOT_W'(QWORDS_PER_BEAT - 1)) begin
              if (seg_d.flags) begin
                phase_d = PARSE_FLAG;
              end else begin
                complete            = 1'b1;
                complete_count      = complete_count + 2'd1;
                beats_left_d        = beats_left_d - SEG_LEN_W'(1);
                phase_d             = (beats_left_d == '0) ? PARSE_HEADER : PARSE_DATA;
                complete_entry.data = assembly_d;
              end
            end
            slot_d = slot_d + BEAT_SLOT_W'(1);
          end
          PARSE_FLAG: begin
            complete            = 1'b1;
            complete_count      = complete_count + 2'd1;
            complete_entry.flag = qword;
            complete_entry.data = assembly_d;
            beats_left_d        = beats_left_d - SEG_LEN_W'(1);
            phase_d             = (beats_left_d == '0) ? PARSE_HEADER : PARSE_DATA;
          end
          default: phase_d = PARSE_HEADER;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PARSE_HEADER;
      slot_q       <= '0;
      beats_left_q <= '0;
      seg_q        <= '0;
    end else if (fsm_cut) begin
      phase_q      <= PARSE_HEADER;
      slot_q       <= '0;
      beats_left_q <= '0;
    end else begin
      phase_q      <= phase_d;
      slot_q       <= slot_d;
      beats_left_q <= beats_left_d;
      seg_q        <= seg_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_q <= '0;
    end else if (in_valid_q) begin
      assembly_q <= assembly_d;
    end
  end

  // entry register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q <= '0;
      if (complete && !fsm_cut) begin
        write_q[complete_vc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_vb_entry <= '0;
    end else if (complete) begin
      up_vb_entry <= complete_entry;
    end
  end

  // the entry completing at the cut goes with the partial segment, so a buffer never sees a write in the cut cycle
  assign up_vb_write = write_q & {NUM_VC{!fsm_cut}};

  ptd_credit_report u_credit_report (
      .clk        (clk),
      .rst_n      (rst_n),
      .vb_up_freed(vb_up_freed),
      .cr_rt_vc   (cr_rt_vc),
      .cr_rt_count(cr_rt_count),
      .rt_cr_sent (rt_cr_sent),
      .fsm_cut    (fsm_cut),
      .fsm_link_up(fsm_link_up)
  );

  assign up_reg_mismatch = 1'b0;

endmodule
