module ptd_rx_vc_buffer
  import ptd_pkg::*;
#(
    parameter bit STREAM = 1'b1
) (
    input  logic                              clk,
    input  ptd_pkg::rst_tree_t                rst_n,
    // unpacker
    input  logic                              up_vb_write,
    input  rx_entry_t                         up_vb_entry,
    output logic               [CREDIT_W-1:0] vb_up_freed,
    // bridge
    output rx_entry_t                         vb_br_entry,
    output logic                              vb_br_valid,
    input  logic                              br_vb_ready,
    // control
    input  logic                              fsm_cut,
    output logic                              vb_held,
    output logic                              vb_fsm_loss,
    output logic                              vb_reg_corrected,
    output logic                              vb_reg_uncorrectable,
    output logic                              vb_reg_mismatch
);

  localparam int unsigned DATA_WORDS = QWORDS_PER_BEAT;
  localparam int unsigned FLAG_BITS = AXI_STRB_W + 3;
  localparam int unsigned FLAG_STORE_W = STREAM ? 0 : FLAG_BITS + ECC_W;
  localparam int unsigned TAG_STORE_W = STREAM ? 3 + BYTE_CNT_W : 3 + AXI_ID_W;
  localparam int unsigned FLAG_LSB = DATA_WORDS * CODE_W;
  localparam int unsigned TAG_LSB = FLAG_LSB + FLAG_STORE_W;
  localparam int unsigned STORE_W = TAG_LSB + TAG_STORE_W + ECC_W;
  localparam int unsigned PTR_W = RX_PTR_W + 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned HELD_W = RX_PTR_W + 2;
  localparam logic [CREDIT_W-1:0] ADVERTISED = STREAM ? CREDIT_W'(RX_DEPTH - 1) : CREDIT_W'(RX_DEPTH);

  // tag fields that a channel never varies are not stored and come back with these values
  localparam rx_tag_t FIXED_TAG = '{
      sop: 1'b0,
      eop: 1'b0,
      last_bytes: STREAM ? '0 : '1,
      kind: 1'b0,
      id: '0,
      abort: 1'b0
  };
  localparam rx_tag_t STORED_TAG = '{
      sop: 1'b1,
      eop: 1'b1,
      last_bytes: STREAM ? '1 : '0,
      kind: !STREAM,
      id: STREAM ? '0 : '1,
      abort: STREAM
  };
  localparam logic [QWORD_W-1:0] FLAG_STORED = QWORD_W'({FLAG_BITS{1'b1}});

  localparam rx_tag_t MARKER_TAG = '{
      sop: 1'b0,
      eop: 1'b1,
      last_bytes: '0,
      kind: 1'b0,
      id: '0,
      abort: 1'b1
  };
  localparam logic [ECC_W-1:0] MARKER_CHECK = ptd_secded_pkg::check_bits(QWORD_W'(MARKER_TAG));

  // output stage occupancy and cut state
  typedef struct packed {
    logic       open;
    logic       withhold;
    logic       inflight;
    logic [1:0] out_count;
  } control_t;

  typedef struct packed {
    logic data;
    logic tag;
  } bad_t;

  logic           [     PTR_W-1:0] wr_ptr_q;
  logic           [     PTR_W-1:0] wr_ptr_d;
  logic           [     PTR_W-1:0] rd_ptr_q;
  logic           [     PTR_W-1:0] rd_ptr_d;
  logic           [  CREDIT_W-1:0] freed_q;
  logic           [  CREDIT_W-1:0] freed_d;
  logic           [     PTR_W-1:0] ram_count;
  logic                            open_q;
  logic                            open_d;
  logic                            withhold_q;
  logic                            withhold_d;
  logic                            inflight_q;
  logic                            inflight_d;
  logic           [           1:0] out_count_q;
  logic           [           1:0] out_count_d;
  control_t                        control_q;
  control_t                        control_d;
  rx_code_entry_t [ OUT_DEPTH-1:0] out_q;
  rx_code_entry_t                  out_load;
  logic                            pop;
  logic                            issue;
  logic                            marker;
  logic                            ram_wr_en;
  // verilator lint_off UNUSEDSIGNAL // only the stored bits of the flag and the tag are kept
  rx_entry_t                       wr_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic           [   STORE_W-1:0] wr_store;
  logic           [   STORE_W-1:0] rd_store;
  rx_entry_t                       rd_entry;
  logic           [DATA_WORDS-1:0] data_single;
  logic           [DATA_WORDS-1:0] data_double;
  logic                            flag_single;
  logic                            flag_double;
  logic                            tag_single;
  logic                            tag_double;
  logic           [ OUT_DEPTH-1:0] out_bad;
  bad_t           [ OUT_DEPTH-1:0] bad_q;
  bad_t           [ OUT_DEPTH-1:0] bad_d;
  logic           [    HELD_W-1:0] held_after_cut;
  logic           [    HELD_W-1:0] free_after_cut;

  logic           [           2:0] wr_ptr_mismatch;
  logic           [           2:0] rd_ptr_mismatch;
  logic           [           2:0] freed_mismatch;
  logic           [           2:0] control_mismatch;
  logic           [           2:0] bad_mismatch;

  ptd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_wr_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(wr_ptr_d),
      .q(wr_ptr_q),
      .mismatch(wr_ptr_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_rd_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(rd_ptr_d),
      .q(rd_ptr_q),
      .mismatch(rd_ptr_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(CREDIT_W),
      .RESET(ADVERTISED)
  ) u_freed (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(freed_d),
      .q(freed_q),
      .mismatch(freed_mismatch)
  );

  assign ram_count   = wr_ptr_q - rd_ptr_q;
  assign vb_up_freed = freed_q;
  assign pop         = vb_br_valid && br_vb_ready;

  // write side, abort marker at the cut of an open stream packet
  assign marker      = STREAM && fsm_cut && open_q;
  assign ram_wr_en   = up_vb_write || marker;

  always_comb begin
    wr_entry = up_vb_entry;
    if (marker) begin
      wr_entry           = '0;
      wr_entry.tag.tag   = MARKER_TAG;
      wr_entry.tag.check = MARKER_CHECK;
    end
  end

  assign wr_ptr_d = wr_ptr_q + PTR_W'(ram_wr_en);

  always_comb begin
    open_d = open_q;
    if (fsm_cut) begin
      open_d = 1'b0;
    end else if (up_vb_write) begin
      open_d = !up_vb_entry.tag.tag.eop;
    end
  end

  // stored word: data codes, flag bits and check bits, tag bits, tag check bits on top
  logic    [TAG_STORE_W-1:0] wr_tag_bits;
  logic    [TAG_STORE_W-1:0] rd_tag_bits;
  rx_tag_t                   rd_tag;

  if (STREAM) begin : g_stream_tag
    assign wr_tag_bits = {
      wr_entry.tag.tag.sop,
      wr_entry.tag.tag.eop,
      wr_entry.tag.tag.last_bytes,
      wr_entry.tag.tag.abort
    };
    assign wr_store = {wr_entry.tag.check, wr_tag_bits, wr_entry.data};
    always_comb begin
      rd_tag = FIXED_TAG;
      {rd_tag.sop, rd_tag.eop, rd_tag.last_bytes, rd_tag.abort} = rd_tag_bits;
    end
  end else begin : g_ms_tag
    assign wr_tag_bits = {
      wr_entry.tag.tag.sop, wr_entry.tag.tag.eop, wr_entry.tag.tag.kind, wr_entry.tag.tag.id
    };
    assign wr_store = {
      wr_entry.tag.check,
      wr_tag_bits,
      wr_entry.flag[CODE_W-1:QWORD_W],
      wr_entry.flag[FLAG_BITS-1:0],
      wr_entry.data
    };
    always_comb begin
      rd_tag = FIXED_TAG;
      {rd_tag.sop, rd_tag.eop, rd_tag.kind, rd_tag.id} = rd_tag_bits;
    end
  end

  ptd_ram_2p #(
      .WORDS(RX_DEPTH),
      .WIDTH(STORE_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(wr_ptr_q[RX_PTR_W-1:0]),
      .wr_data(wr_store),
      .rd_en  (issue),
      .rd_addr(rd_ptr_q[RX_PTR_W-1:0]),
      .rd_data(rd_store)
  );

  // read ahead while the output stage has room
  always_comb begin
    logic [2:0] occupancy;
    occupancy = 3'(out_count_q) + 3'(inflight_q) - 3'(pop);
    issue = ram_count != '0 && occupancy < 3'(OUT_DEPTH) && !(fsm_cut && !STREAM);
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q + PTR_W'(issue);
    if (fsm_cut && !STREAM) begin
      rd_ptr_d = wr_ptr_q;
    end
  end

  // read check
  // The output stage loads the corrected codes, so a stored upset is counted here once and the bridge
  // sees a clean word. A double error leaves the word as read.
  assign rd_tag_bits = rd_store[TAG_LSB+:TAG_STORE_W];

  for (genvar w = 0; w < DATA_WORDS; w++) begin : g_data_decode
    // verilator lint_off UNUSEDSIGNAL // the corrected code carries the data on
    logic [QWORD_W-1:0] data;
    // verilator lint_on UNUSEDSIGNAL
    ptd_secded_fix u_fix (
        .code  (rd_store[w*CODE_W+:CODE_W]),
        .fixed (rd_entry.data[w]),
        .data  (data),
        .single(data_single[w]),
        .double(data_double[w])
    );
  end

  if (STREAM) begin : g_stream_flag
    assign rd_entry.flag = '0;
    assign flag_single   = 1'b0;
    assign flag_double   = 1'b0;
  end else begin : g_ms_flag
    qword_code_t               flag_read;
    // verilator lint_off UNUSEDSIGNAL // the reserved bits of the corrected flag are not kept
    qword_code_t               flag_fixed;
    // verilator lint_on UNUSEDSIGNAL
    logic        [QWORD_W-1:0] copy;
    logic                      corrected;
    logic                      failed;
    assign flag_read = {
      rd_store[FLAG_LSB+FLAG_BITS+:ECC_W],
      {(QWORD_W - FLAG_BITS) {1'b0}},
      rd_store[FLAG_LSB+:FLAG_BITS]
    };
    ptd_secded_fix u_fix (
        .code  (flag_read),
        .fixed (flag_fixed),
        .data  (copy),
        .single(corrected),
        .double(failed)
    );
    // A correction into the unstored reserved bits is a miscorrected multiple error. Only the stored
    // bits are taken from the corrected word, so such a flag goes on as read.
    assign flag_single = corrected && (copy & ~FLAG_STORED) == '0;
    assign flag_double = failed || (copy & ~FLAG_STORED) != '0;
    assign rd_entry.flag = {
      flag_fixed[CODE_W-1:QWORD_W], {(QWORD_W - FLAG_BITS) {1'b0}}, flag_fixed[FLAG_BITS-1:0]
    };
  end

  // so is a correction into an unstored tag bit, which is dropped in the same way
  // verilator lint_off UNUSEDSIGNAL // the tag bits are taken from the decoded data
  qword_code_t               tag_fixed;
  // verilator lint_on UNUSEDSIGNAL
  logic        [QWORD_W-1:0] tag_copy;
  logic                      tag_decode_single;
  logic                      tag_decode_double;
  logic                      tag_flip_unstored;

  ptd_secded_fix u_tag_fix (
      .code  ({rd_store[STORE_W-1-:ECC_W], QWORD_W'(rd_tag)}),
      .fixed (tag_fixed),
      .data  (tag_copy),
      .single(tag_decode_single),
      .double(tag_decode_double)
  );

  always_comb begin
    rd_entry.tag.check = tag_fixed[CODE_W-1:QWORD_W];
    rd_entry.tag.tag = (rx_tag_t'(tag_copy[$bits(rx_tag_t)-1:0]) & STORED_TAG) |
        (FIXED_TAG & ~STORED_TAG);
  end

  assign tag_flip_unstored = ((tag_copy ^ QWORD_W'(rd_tag)) & ~QWORD_W'(STORED_TAG)) != '0;
  assign tag_single = tag_decode_single && !tag_flip_unstored;
  assign tag_double = tag_decode_double || tag_flip_unstored;

  assign rd_entry.data_bad = |data_double || flag_double;
  assign rd_entry.tag_bad = tag_double;

  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      vb_reg_corrected     <= 1'b0;
      vb_reg_uncorrectable <= 1'b0;
    end else begin
      vb_reg_corrected     <= inflight_q && (|data_single || flag_single || tag_single);
      vb_reg_uncorrectable <= inflight_q && (rd_entry.data_bad || rd_entry.tag_bad);
    end
  end

  // output stage, first word falls through
  always_comb begin
    inflight_d  = issue;
    out_count_d = out_count_q + 2'(inflight_q) - 2'(pop);
    if (fsm_cut && !STREAM) begin
      inflight_d  = 1'b0;
      out_count_d = '0;
    end
  end

  // code words only, qualified by the voted count, and the bad marks go to u_bad
  assign out_load = '{data: rd_entry.data, flag: rd_entry.flag, tag: rd_entry.tag};

  always_ff @(posedge clk) begin
    if (pop) begin
      out_q[0] <= out_q[1];
    end
    if (inflight_q) begin
      if (out_count_q == 2'd0 || (out_count_q == 2'd1 && pop)) begin
        out_q[0] <= out_load;
      end else begin
        out_q[1] <= out_load;
      end
    end
  end

  // the bad marks steer drops and cuts, so they are voted beside the coded entry
  always_comb begin
    bad_d = bad_q;
    if (pop) begin
      bad_d[0] = bad_q[1];
    end
    if (inflight_q) begin
      if (out_count_q == 2'd0 || (out_count_q == 2'd1 && pop)) begin
        bad_d[0] = '{data: rd_entry.data_bad, tag: rd_entry.tag_bad};
      end else begin
        bad_d[1] = '{data: rd_entry.data_bad, tag: rd_entry.tag_bad};
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(bad_q))
  ) u_bad (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (bad_d),
      .q       (bad_q),
      .mismatch(bad_mismatch)
  );

  always_comb begin
    vb_br_entry.data     = out_q[0].data;
    vb_br_entry.flag     = out_q[0].flag;
    vb_br_entry.tag      = out_q[0].tag;
    vb_br_entry.data_bad = bad_q[0].data;
    vb_br_entry.tag_bad  = bad_q[0].tag;
  end

  // a memory-mapped buffer holds a bad entry at its head and asks for the cut, which discards it
  for (genvar e = 0; e < OUT_DEPTH; e++) begin : g_out_bad
    assign out_bad[e] = out_count_q > 2'(e) && (bad_q[e].data || bad_q[e].tag);
  end

  assign vb_br_valid = out_count_q != '0 && (STREAM || !out_bad[0]);
  assign vb_held = ram_count != '0 || inflight_q || out_count_q != '0;
  assign vb_fsm_loss = !STREAM && (|out_bad);

  // a stream buffer rebases to its free space less the reserve, and a full one to zero with its next release
  // withheld to win the reserve back
  assign held_after_cut = STREAM ? HELD_W'(ram_count) + HELD_W'(inflight_q) + HELD_W'(out_count_q)
                                   - HELD_W'(pop) + HELD_W'(marker)
                                 : '0;
  assign free_after_cut = HELD_W'(RX_DEPTH) - held_after_cut;

  always_comb begin
    freed_d = freed_q + CREDIT_W'(pop && !withhold_q);
    if (fsm_cut) begin
      if (!STREAM) begin
        freed_d = CREDIT_W'(RX_DEPTH);
      end else if (free_after_cut == '0) begin
        freed_d = '0;
      end else begin
        freed_d = CREDIT_W'(free_after_cut - HELD_W'(1));
      end
    end
  end

  always_comb begin
    withhold_d = withhold_q;
    if (fsm_cut) begin
      withhold_d = STREAM && free_after_cut == '0;
    end else if (pop) begin
      withhold_d = 1'b0;
    end
  end

  always_comb begin
    control_d.open      = open_d;
    control_d.withhold  = withhold_d;
    control_d.inflight  = inflight_d;
    control_d.out_count = out_count_d;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (control_d),
      .q       (control_q),
      .mismatch(control_mismatch)
  );

  assign open_q = control_q.open;
  assign withhold_q = control_q.withhold;
  assign inflight_q = control_q.inflight;
  assign out_count_q = control_q.out_count;

  assign vb_reg_mismatch = |{wr_ptr_mismatch, rd_ptr_mismatch, freed_mismatch, control_mismatch, bad_mismatch};

endmodule
