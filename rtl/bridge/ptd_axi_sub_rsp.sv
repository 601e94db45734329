module ptd_axi_sub_rsp
  import ptd_pkg::*;
#(
    parameter int unsigned IN_DEPTH = 2
) (
    input  logic                                clk,
    input  ptd_pkg::rst_tree_t                  rst_n,
    // accepted requests
    input  logic                                axi_aw_take,
    input  logic               [  AXI_ID_W-1:0] axi_aw_id,
    input  logic                                axi_ar_take,
    input  logic               [  AXI_ID_W-1:0] axi_ar_id,
    input  logic               [           7:0] axi_ar_len,
    input  logic                                axi_w_last_take,
    output logic                                axi_aw_ready_q,
    output logic                                axi_ar_ready_q,
    // responses
    output logic               [  AXI_ID_W-1:0] axi_b_id_q,
    output logic               [           1:0] axi_b_resp_q,
    output logic                                axi_b_valid_q,
    input  logic                                axi_b_ready,
    output logic               [  AXI_ID_W-1:0] axi_r_id_q,
    output logic               [AXI_DATA_W-1:0] axi_r_data,
    output logic               [           1:0] axi_r_resp_q,
    output logic                                axi_r_last_q,
    output logic                                axi_r_valid_q,
    input  logic                                axi_r_ready,
    // incoming receive buffer
    /* verilator lint_off UNUSEDSIGNAL */  // a memory-mapped buffer never passes a bad entry
    input  rx_entry_t                           vb_br_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                vb_br_valid,
    output logic                                br_vb_ready,
    // control
    input  logic                                cut,
    output logic                                reg_corrected,
    output logic                                reg_uncorrectable,
    output logic                                reg_loss,
    output logic                                reg_mismatch
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned IN_IDX_W = $clog2(IN_DEPTH);
  localparam int unsigned READ_INFO_W = 9;
  localparam int unsigned WRITE_INFO_W = 7;
  localparam int unsigned TRACK_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned ENTRY_QWORDS = QWORDS_PER_BEAT + 1;
  localparam int unsigned ENTRY_CODE_W = ENTRY_QWORDS * CODE_W;
  localparam int unsigned TAG_W = $bits(rx_tag_t);

  typedef struct packed {
    logic [IN_IDX_W:0] wr;
    logic [IN_IDX_W:0] rd;
    logic              ready;
  } in_state_t;

  typedef struct packed {
    logic [WRITE_INFO_W-1:0] aw;
    logic [WRITE_INFO_W-1:0] w_in;
  } write_seq_t;

  typedef struct packed {
    logic                bad;
    logic                kind;
    logic [AXI_ID_W-1:0] id;
  } in_meta_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    logic                last;
  } r_port_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_port_t;

  // response ingress, code words in the queue and the decoded tag voted beside them
  logic [IN_IDX_W:0] in_wr_q, in_rd_q, in_used_next, in_head_next;
  in_state_t in_state_q, in_state_d;
  logic in_push, in_pop, in_valid, in_bad;
  in_meta_t [IN_DEPTH-1:0] in_meta_q, in_meta_d;
  in_meta_t in_head;
  logic [ENTRY_CODE_W-1:0] in_head_code;
  logic [ENTRY_QWORDS*QWORD_W-1:0] in_head_data;
  logic [ENTRY_QWORDS-1:0] in_single, in_double;
  /* verilator lint_off UNUSEDSIGNAL */  // stream fields and reserved bits do not apply
  logic [ENTRY_CODE_W-1:0] in_head_fixed;
  flag_qword_t in_flag;
  mm_hdr_t in_hdr;
  rx_tag_t tag_fixed;
  logic [QWORD_W-1:0] tag_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_single, tag_double, tag_outside;

  // r data codes held for the pins
  beat_code_t r_code_q;
  logic [QWORDS_PER_BEAT-1:0] r_single, r_double;
  logic r_take;

  // trackers
  logic read_room, write_room;
  logic read_doomed, write_doomed;
  logic [READ_INFO_W-1:0] read_info, read_drain_info, read_update_info;
  logic [WRITE_INFO_W-1:0] write_drain_info;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic read_busy, write_busy;
  logic [WRITE_INFO_W-1:0] write_info;
  logic [TRACK_W-1:0] read_total, write_total;
  /* verilator lint_on UNUSEDSIGNAL */

  logic read_drain_valid, write_drain_valid;
  logic [AXI_ID_W-1:0] read_drain_id, write_drain_id;
  logic read_update, read_update_pop, write_update;
  logic [IDS-1:0] write_blocked_q, write_blocked_d;
  logic write_blocked_en;

  // write sequence numbers
  logic [WRITE_INFO_W-1:0] aw_seq_q, w_in_seq_q, w_seq_diff;
  write_seq_t write_seq_q, write_seq_d;
  logic write_data_done;

  logic r_free, b_free;
  logic r_held_q, r_held_next, b_held_next;
  logic r_drain_go, r_resp_go, b_drain_go, b_resp_go;
  r_port_t r_port_q, r_port_d;
  b_port_t b_port_q, b_port_d;
  logic r_port_en, b_port_en;

  logic read_tracker_mismatch, write_tracker_mismatch;
  logic [2:0] in_mismatch, in_meta_mismatch, in_queue_mismatch, write_seq_mismatch;
  logic [2:0] write_blocked_mismatch, r_held_mismatch, r_port_mismatch, b_port_mismatch;

  assign in_valid = in_wr_q != in_rd_q;
  assign in_head  = in_meta_q[in_rd_q[IN_IDX_W-1:0]];
  assign in_push  = vb_br_valid && br_vb_ready && !cut;

  always_comb begin
    in_used_next = in_wr_q - in_rd_q;
    if (in_push) in_used_next = in_used_next + 1'b1;
    if (in_pop) in_used_next = in_used_next - 1'b1;
    if (cut) in_used_next = '0;
  end

  always_comb begin
    in_state_d.wr = in_wr_q;
    in_state_d.rd = in_rd_q;
    in_state_d.ready = in_used_next < (IN_IDX_W + 1)'(IN_DEPTH);
    if (cut) begin
      in_state_d.wr = '0;
      in_state_d.rd = '0;
    end else begin
      if (in_push) in_state_d.wr = in_wr_q + 1'b1;
      if (in_pop) in_state_d.rd = in_rd_q + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(in_state_t))
  ) u_in_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (in_state_d),
      .q       (in_state_q),
      .mismatch(in_mismatch)
  );

  assign in_wr_q = in_state_q.wr;
  assign in_rd_q = in_state_q.rd;
  assign br_vb_ready = in_state_q.ready;

  // tag decoded on entry, a correction that names a bit outside the tag is uncorrectable
  ptd_secded_dec u_tag_dec (
      .code  ({vb_br_entry.tag.check, QWORD_W'(vb_br_entry.tag.tag)}),
      .data  (tag_data),
      .single(tag_single),
      .double(tag_double)
  );

  assign tag_fixed   = rx_tag_t'(tag_data[TAG_W-1:0]);
  assign tag_outside = |tag_data[QWORD_W-1:TAG_W];

  always_comb begin
    in_meta_d = in_meta_q;
    in_meta_d[in_wr_q[IN_IDX_W-1:0]] = '{
        bad: tag_double || tag_outside,
        kind: tag_fixed.kind,
        id: tag_fixed.id
    };
  end

  ptd_tmr_reg #(
      .WIDTH($bits(in_meta_q))
  ) u_in_meta (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (in_push),
      .d       (in_meta_d),
      .q       (in_meta_q),
      .mismatch(in_meta_mismatch)
  );

  // data and flag codes, flag above the data
  assign in_head_next = cut ? '0 : in_rd_q + (IN_IDX_W + 1)'(in_pop);

  ptd_axi_sub_queue #(
      .WORDS(IN_DEPTH),
      .WIDTH(ENTRY_CODE_W)
  ) u_in_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (in_push),
      .push_ptr     (in_wr_q),
      .push_code    ({vb_br_entry.flag, vb_br_entry.data}),
      .head_move    (in_pop || cut),
      .head_ptr_next(in_head_next),
      .head_code    (in_head_code),
      .reg_mismatch (in_queue_mismatch)
  );

  // The head is corrected beside the tracker lookup. The flag and the B header feed the voted
  // port registers as data, and R data goes on as corrected codes.
  for (genvar q = 0; q < ENTRY_QWORDS; q++) begin : g_in_check
    ptd_secded_fix u_fix (
        .code  (in_head_code[q*CODE_W+:CODE_W]),
        .fixed (in_head_fixed[q*CODE_W+:CODE_W]),
        .data  (in_head_data[q*QWORD_W+:QWORD_W]),
        .single(in_single[q]),
        .double(in_double[q])
    );
  end

  assign in_flag = flag_qword_t'(in_head_data[BEAT_W+:QWORD_W]);
  assign in_hdr  = mm_hdr_t'(in_head_data[BEAT_W-1:0]);
  assign in_bad  = in_valid && (in_head.bad || (|in_double));

  // outstanding reads
  ptd_axi_sub_tracker #(
      .SLOTS (AXI_OUTSTANDING),
      .INFO_W(READ_INFO_W)
  ) u_read_tracker (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut         (cut),
      .alloc_valid (axi_ar_take),
      .alloc_id    (axi_ar_id),
      .alloc_info  (READ_INFO_W'(axi_ar_len) + 1'b1),
      .held_next   (r_held_next),
      .room_q      (read_room),
      .look_id     (in_head.id),
      .look_busy   (read_busy),
      .look_doomed (read_doomed),
      .look_info   (read_info),
      .drain_mask  ('0),
      .drain_valid (read_drain_valid),
      .drain_id    (read_drain_id),
      .drain_info  (read_drain_info),
      .update_valid(read_update),
      .update_drain(r_drain_go),
      .update_pop  (read_update_pop),
      .update_info (read_update_info),
      .total_q     (read_total),
      .reg_mismatch(read_tracker_mismatch)
  );

  // outstanding writes, info is the write sequence number
  ptd_axi_sub_tracker #(
      .SLOTS (AXI_OUTSTANDING),
      .INFO_W(WRITE_INFO_W)
  ) u_write_tracker (
      .clk         (clk),
      .rst_n       (rst_n),
      .cut         (cut),
      .alloc_valid (axi_aw_take),
      .alloc_id    (axi_aw_id),
      .alloc_info  (aw_seq_q),
      .held_next   (b_held_next),
      .room_q      (write_room),
      .look_id     (in_head.id),
      .look_busy   (write_busy),
      .look_doomed (write_doomed),
      .look_info   (write_info),
      .drain_mask  (write_blocked_q),
      .drain_valid (write_drain_valid),
      .drain_id    (write_drain_id),
      .drain_info  (write_drain_info),
      .update_valid(write_update),
      .update_drain(b_drain_go),
      .update_pop  (1'b1),
      .update_info ('0),
      .total_q     (write_total),
      .reg_mismatch(write_tracker_mismatch)
  );

  assign axi_aw_ready_q = write_room;
  assign axi_ar_ready_q = read_room;

  // a failed write completes once the manager has sent all of its data
  assign w_seq_diff = w_in_seq_q - write_drain_info;
  assign write_data_done = (w_seq_diff != '0) && !w_seq_diff[WRITE_INFO_W-1];

  always_comb begin
    write_seq_d.aw   = aw_seq_q + WRITE_INFO_W'(axi_aw_take);
    write_seq_d.w_in = w_in_seq_q + WRITE_INFO_W'(axi_w_last_take);
    write_blocked_d  = write_blocked_q;
    if (axi_w_last_take) write_blocked_d = '0;
    else write_blocked_d[write_drain_id] = 1'b1;
  end

  assign write_blocked_en = axi_w_last_take || (write_drain_valid && !write_data_done);

  ptd_tmr_reg #(
      .WIDTH($bits(write_seq_t))
  ) u_write_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (axi_aw_take || axi_w_last_take),
      .d       (write_seq_d),
      .q       (write_seq_q),
      .mismatch(write_seq_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(IDS)
  ) u_write_blocked (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_blocked_en),
      .d       (write_blocked_d),
      .q       (write_blocked_q),
      .mismatch(write_blocked_mismatch)
  );

  assign aw_seq_q = write_seq_q.aw;
  assign w_in_seq_q = write_seq_q.w_in;

  // completion selection, error completion first
  assign r_free = !axi_r_valid_q || axi_r_ready;
  assign b_free = !axi_b_valid_q || axi_b_ready;

  assign r_drain_go = read_drain_valid && r_free;
  assign r_resp_go = in_valid && in_head.kind == KIND_READ && !cut && r_free && !r_drain_go &&
      !read_doomed && !in_bad;
  assign b_drain_go = write_drain_valid && write_data_done && b_free;
  assign b_resp_go = in_valid && in_head.kind == KIND_WRITE && !cut && b_free &&
      !b_drain_go && !write_doomed && !in_bad;
  assign in_pop = r_resp_go || b_resp_go;

  always_comb begin
    read_update = r_drain_go || r_resp_go;
    read_update_info = (r_drain_go ? read_drain_info : read_info) - 1'b1;
    read_update_pop = read_update_info == '0;
    write_update = b_drain_go || b_resp_go;
  end

  // a completed transaction counts as outstanding until its last response is taken
  always_comb begin
    r_held_next = r_held_q && !axi_r_ready;
    if (r_drain_go || r_resp_go) r_held_next = read_update_pop;
    b_held_next = (axi_b_valid_q && !axi_b_ready) || b_drain_go || b_resp_go;
  end

  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_r_held (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (r_held_next),
      .q       (r_held_q),
      .mismatch(r_held_mismatch)
  );

  // r port, control voted and data plain
  assign r_port_en = r_drain_go || r_resp_go || axi_r_ready;

  always_comb begin
    r_port_d = r_port_q;
    if (r_drain_go) begin
      r_port_d.valid = 1'b1;
      r_port_d.id = read_drain_id;
      r_port_d.resp = RESP_SLVERR;
      r_port_d.last = read_update_pop;
    end else if (r_resp_go) begin
      r_port_d.valid = 1'b1;
      r_port_d.id = in_head.id;
      r_port_d.resp = in_flag.resp;
      r_port_d.last = in_flag.last;
    end else begin
      r_port_d.valid = 1'b0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(r_port_t))
  ) u_r_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (r_port_en),
      .d       (r_port_d),
      .q       (r_port_q),
      .mismatch(r_port_mismatch)
  );

  assign axi_r_valid_q = r_port_q.valid;
  assign axi_r_id_q    = r_port_q.id;
  assign axi_r_resp_q  = r_port_q.resp;
  assign axi_r_last_q  = r_port_q.last;

  // the all-zero word is a code word
  always_ff @(posedge clk) begin
    if (r_drain_go) r_code_q <= '0;
    else if (r_resp_go) r_code_q <= in_head_fixed[BEAT_CODE_W-1:0];
  end

  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_r_dec
    ptd_secded_dec u_dec (
        .code  (r_code_q[q]),
        .data  (axi_r_data[q*QWORD_W+:QWORD_W]),
        .single(r_single[q]),
        .double(r_double[q])
    );
  end

  // error events, the r register counts only its own upsets
  assign r_take = axi_r_valid_q && axi_r_ready;
  assign reg_corrected = (in_push && tag_single && !tag_outside) || (in_pop && (|in_single)) ||
      (r_take && (|r_single));
  assign reg_uncorrectable = r_take && (|r_double);
  assign reg_loss = in_bad;

  // b port
  assign b_port_en = b_drain_go || b_resp_go || axi_b_ready;

  always_comb begin
    b_port_d = b_port_q;
    if (b_drain_go) begin
      b_port_d.valid = 1'b1;
      b_port_d.id = write_drain_id;
      b_port_d.resp = RESP_SLVERR;
    end else if (b_resp_go) begin
      b_port_d.valid = 1'b1;
      b_port_d.id = in_head.id;
      b_port_d.resp = in_hdr.resp;
    end else begin
      b_port_d.valid = 1'b0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(b_port_t))
  ) u_b_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (b_port_en),
      .d       (b_port_d),
      .q       (b_port_q),
      .mismatch(b_port_mismatch)
  );

  assign axi_b_valid_q = b_port_q.valid;
  assign axi_b_id_q = b_port_q.id;
  assign axi_b_resp_q = b_port_q.resp;

  assign reg_mismatch = |{
      in_mismatch,
      in_meta_mismatch,
      in_queue_mismatch,
      read_tracker_mismatch,
      write_tracker_mismatch,
      write_seq_mismatch,
      write_blocked_mismatch,
      r_held_mismatch,
      r_port_mismatch,
      b_port_mismatch
  };

endmodule
