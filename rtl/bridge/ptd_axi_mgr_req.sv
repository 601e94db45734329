module ptd_axi_mgr_req
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned CODE_BITS = QWORDS_PER_BEAT * CODE_W + ECC_W + AXI_STRB_W + 3
) (
    input  logic                               clk,
    input  ptd_pkg::rst_tree_t                 rst_n,
    // incoming receive buffer
    input  rx_entry_t                          vb_br_entry,
    input  logic                               vb_br_valid,
    output logic                               br_vb_ready,
    // head of the ingress
    input  logic                               pop,
    output logic                               head_valid,
    output logic                               head_sop,
    output logic                               head_eop,
    output logic                               head_kind,
    output logic               [ AXI_ID_W-1:0] head_id,
    output logic               [          7:0] head_len,
    output logic               [CODE_BITS-1:0] head_code,
    output logic                               head_bad,
    output logic                               head_report,
    output logic                               head_corrected,
    // control
    input  logic                               fsm_cut,
    output logic                               push_corrected,
    output logic                               reg_mismatch
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned DATA_CODE_W = QWORDS_PER_BEAT * CODE_W;
  localparam int unsigned FLAG_USED_W = CODE_BITS - DATA_CODE_W - ECC_W;
  localparam int unsigned WORDS = QWORDS_PER_BEAT + 1;

  // control fields of an entry, from the decoded tag
  typedef struct packed {
    logic                sop;
    logic                eop;
    logic                kind;
    logic [AXI_ID_W-1:0] id;
    logic                reported;
    logic                tag_double;
  } meta_t;

  meta_t [DEPTH-1:0] meta_q, meta_d;
  meta_t head;
  logic [IDX_W:0] wr_q, rd_q, wr_d, rd_d, used_next, head_next;
  logic ready_d, push, rd_en;
  logic bypass_q, bypass_d, bypass_en;
  logic [CODE_BITS-1:0] wr_code, ram_code, bypass_code_q, head_read;
  logic [WORDS*CODE_W-1:0] head_full;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the header, flag and tag
  logic [WORDS*QWORD_W-1:0] head_data;
  logic [WORDS*CODE_W-1:0] head_fixed;
  logic [QWORD_W-1:0] tag_data;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // stream fields of the tag, header fields but the length
  rx_tag_t tag;
  mm_hdr_t head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_single, tag_double;
  logic [WORDS-1:0] head_single;
  logic [WORDS-1:0] head_double;
  logic [2:0] wr_mismatch, rd_mismatch, ready_mismatch, meta_mismatch, bypass_mismatch;

  assign push = vb_br_valid && br_vb_ready && !fsm_cut;
  assign head_valid = wr_q != rd_q;
  assign head = meta_q[rd_q[IDX_W-1:0]];

  // pointers and registered ready
  always_comb begin
    used_next = wr_q - rd_q;
    if (push) used_next = used_next + 1'b1;
    if (pop) used_next = used_next - 1'b1;
    if (fsm_cut) used_next = '0;
  end

  assign wr_d = fsm_cut ? '0 : wr_q + 1'b1;
  assign rd_d = fsm_cut ? '0 : rd_q + 1'b1;
  assign ready_d = used_next < (IDX_W + 1)'(DEPTH);

  ptd_tmr_reg #(
      .WIDTH(IDX_W + 1)
  ) u_in_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (fsm_cut || push),
      .d       (wr_d),
      .q       (wr_q),
      .mismatch(wr_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(IDX_W + 1)
  ) u_in_rd (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (fsm_cut || pop),
      .d       (rd_d),
      .q       (rd_q),
      .mismatch(rd_mismatch)
  );

  ptd_tmr_reg u_in_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ready_d),
      .q       (br_vb_ready),
      .mismatch(ready_mismatch)
  );

  // tag decode on arrival
  ptd_secded_dec u_tag_dec (
      .code  ({vb_br_entry.tag.check, QWORD_W'(vb_br_entry.tag.tag)}),
      .data  (tag_data),
      .single(tag_single),
      .double(tag_double)
  );

  assign tag = rx_tag_t'(tag_data[$bits(rx_tag_t)-1:0]);

  // The receive buffer has already signaled a loss for an entry that it marks bad, so such an
  // entry is held at the head like any other uncorrectable one but is not reported again.
  always_comb begin
    meta_d = meta_q;
    meta_d[wr_q[IDX_W-1:0]] = '{
        sop: tag.sop,
        eop: tag.eop,
        kind: tag.kind,
        id: tag.id,
        reported: vb_br_entry.data_bad || vb_br_entry.tag_bad,
        tag_double: tag_double
    };
  end

  ptd_tmr_reg #(
      .WIDTH($bits(meta_q))
  ) u_in_meta (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (push),
      .d       (meta_d),
      .q       (meta_q),
      .mismatch(meta_mismatch)
  );

  assign push_corrected = push && tag_single && !vb_br_entry.tag_bad;

  // The flag qword is stored shortened, as its check bits and its strobe, response and last
  // bits. The reserved bits are zero in every flag and are restored as zeros before the decoder.
  assign wr_code = {
    vb_br_entry.flag[CODE_W-1-:ECC_W], vb_br_entry.flag[FLAG_USED_W-1:0], vb_br_entry.data
  };

  // The head is read one cycle ahead, from the address it will have after this cycle's pop. An
  // entry that becomes the head in the cycle it is written is taken from the bypass register
  // instead, because the ram must not read the word it writes.
  assign head_next = fsm_cut ? '0 : rd_q + (IDX_W + 1)'(pop);
  assign rd_en = pop && head_next != wr_q;
  assign bypass_en = fsm_cut || rd_en || (push && head_next == wr_q);
  assign bypass_d = !fsm_cut && !rd_en;

  ptd_ram_2p #(
      .WORDS(DEPTH),
      .WIDTH(CODE_BITS)
  ) u_in_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_q[IDX_W-1:0]),
      .wr_data(wr_code),
      .rd_en  (rd_en),
      .rd_addr(head_next[IDX_W-1:0]),
      .rd_data(ram_code)
  );

  ptd_tmr_reg u_in_bypass (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (bypass_en),
      .d       (bypass_d),
      .q       (bypass_q),
      .mismatch(bypass_mismatch)
  );

  always_ff @(posedge clk) begin
    if (push && head_next == wr_q) bypass_code_q <= wr_code;
  end

  assign head_read = bypass_q ? bypass_code_q : ram_code;

  // head correction, the output registers take the corrected words
  assign head_full = {
    head_read[CODE_BITS-1-:ECC_W],
    {(QWORD_W - FLAG_USED_W) {1'b0}},
    head_read[DATA_CODE_W+:FLAG_USED_W],
    head_read[DATA_CODE_W-1:0]
  };

  for (genvar q = 0; q < WORDS; q++) begin : g_head_ecc
    ptd_secded_fix u_fix (
        .code  (head_full[q*CODE_W+:CODE_W]),
        .fixed (head_fixed[q*CODE_W+:CODE_W]),
        .data  (head_data[q*QWORD_W+:QWORD_W]),
        .single(head_single[q]),
        .double(head_double[q])
    );
  end

  assign head_code = {
    head_fixed[WORDS*CODE_W-1-:ECC_W],
    head_fixed[DATA_CODE_W+:FLAG_USED_W],
    head_fixed[DATA_CODE_W-1:0]
  };

  assign head_sop = head.sop;
  assign head_eop = head.eop;
  assign head_kind = head.kind;
  assign head_id = head.id;
  assign head_hdr = mm_hdr_t'(head_data[BEAT_W-1:0]);
  assign head_len = head_hdr.len;
  assign head_bad = head_valid && (head.reported || head.tag_double || |head_double);
  assign head_report = head_valid && !head.reported && (head.tag_double || |head_double);

  // counted here once, the output registers count only their own upsets
  assign head_corrected = head_valid && |head_single;

  assign reg_mismatch = |{wr_mismatch, rd_mismatch, ready_mismatch, meta_mismatch, bypass_mismatch};

endmodule
