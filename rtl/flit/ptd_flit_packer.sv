module ptd_flit_packer
  import ptd_pkg::*;
(
    input  logic                                 clk,
    input  ptd_pkg::rst_tree_t                   rst_n,
    // arbiter
    input  seg_desc_t                            ta_pk_desc,
    input  logic                                 ta_pk_valid,
    output logic                                 pk_ta_ready,
    // bridges
    input  txc_beat_t          [     NUM_VC-1:0] br_pk_beat,
    output logic               [     NUM_VC-1:0] pk_br_pop,
    // retry transmitter
    output logic                                 pk_rt_avail,
    input  logic                                 rt_pk_take,
    input  logic               [FLIT_BEAT_W-1:0] rt_pk_beat_idx,
    output beat_code_t                           pk_rt_payload,
    // control
    input  logic                                 fsm_cut,
    output logic                                 pk_reg_mismatch
);

  localparam int unsigned RESIDUE_QWORDS = 14;
  localparam int unsigned CHUNK_QWORDS = QWORDS_PER_BEAT + 2;
  localparam int unsigned FILL_W = $clog2(RESIDUE_QWORDS + 1);
  localparam int unsigned LAST_BEAT = BEATS_PER_FLIT - 1;

  typedef struct packed {
    logic [FILL_W-1:0]    count;
    logic [SEG_LEN_W-1:0] beats_left;
    logic [VC_W-1:0]      seg_vc;
    logic                 seg_flags;
    logic                 pad;
  } pack_state_t;

  pack_state_t                                  state_q;
  pack_state_t                                  state_d;
  logic        [               2:0]             state_mismatch;
  logic        [RESIDUE_QWORDS-1:0][CODE_W-1:0] residue_q;
  logic        [RESIDUE_QWORDS-1:0][CODE_W-1:0] residue_d;
  logic        [        FILL_W-1:0]             count_q;
  logic        [        FILL_W-1:0]             count_d;
  logic        [     SEG_LEN_W-1:0]             beats_left_q;
  logic        [     SEG_LEN_W-1:0]             beats_left_d;
  logic        [          VC_W-1:0]             seg_vc_q;
  logic        [          VC_W-1:0]             seg_vc_d;
  logic                                         seg_flags_q;
  logic                                         seg_flags_d;
  logic                                         pad_q;
  logic                                         pad_d;
  logic        [        FILL_W-1:0]             take_qwords;
  logic        [        FILL_W-1:0]             consumed;
  logic                                         residue_en;
  logic        [        FILL_W-1:0]             kept;
  logic                                         space_ok;
  logic                                         seg_start;
  logic                                         seg_continue;
  logic                                         produce;
  logic        [          VC_W-1:0]             beat_vc;
  logic                                         beat_flags;
  txc_beat_t                                    beat;
  seg_hdr_t                                     header;
  qword_code_t                                  header_code;
  logic        [  CHUNK_QWORDS-1:0][CODE_W-1:0] chunk;
  logic        [        FILL_W-1:0]             chunk_len;

  // qwords leaving towards the flit
  assign take_qwords = (rt_pk_beat_idx == FLIT_BEAT_W'(LAST_BEAT)) ? FILL_W'(QWORDS_PER_BEAT - 1)
                                                                    : FILL_W'(QWORDS_PER_BEAT);

  always_comb begin
    consumed = '0;
    if (rt_pk_take && !pad_q) begin
      consumed = (count_q < take_qwords) ? count_q : take_qwords;
    end
  end

  assign kept         = count_q - consumed;

  // room is checked before this cycle's take, which keeps rt_pk_take off the pop and ready paths
  // the two extra residue qwords cover the take that is not counted
  assign space_ok     = count_q <= FILL_W'(RESIDUE_QWORDS - CHUNK_QWORDS);

  // next beat from the bridge
  assign seg_start    = space_ok && beats_left_q == '0 && ta_pk_valid;
  assign seg_continue = space_ok && beats_left_q != '0;
  assign produce      = seg_start || seg_continue;
  assign pk_ta_ready  = space_ok && beats_left_q == '0;
  assign beat_vc      = seg_start ? ta_pk_desc.vc : seg_vc_q;
  assign beat_flags   = seg_start ? ta_pk_desc.flags : seg_flags_q;
  assign beat         = br_pk_beat[beat_vc];

  always_comb begin
    pk_br_pop = '0;
    if (produce) begin
      pk_br_pop[beat_vc] = 1'b1;
    end
  end

  always_comb begin
    header            = '0;
    header.valid      = 1'b1;
    header.vc         = ta_pk_desc.vc;
    header.sop        = ta_pk_desc.sop;
    header.eop        = ta_pk_desc.eop;
    header.len        = ta_pk_desc.len;
    header.last_bytes = ta_pk_desc.last_bytes;
    header.flags      = ta_pk_desc.flags;
    header.kind       = ta_pk_desc.kind;
    header.id         = ta_pk_desc.id;
  end

  // segment header code word
  assign header_code = {ptd_secded_pkg::check_bits(header), header};

  // header, beat and flag qword
  always_comb begin
    chunk = '0;
    if (seg_start) begin
      chunk[0] = header_code;
      for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
        chunk[q+1] = beat.data[q];
      end
      chunk[QWORDS_PER_BEAT+1] = beat.flag;
      chunk_len = FILL_W'(QWORDS_PER_BEAT + 1) + FILL_W'(beat_flags);
    end else begin
      for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
        chunk[q] = beat.data[q];
      end
      chunk[QWORDS_PER_BEAT] = beat.flag;
      chunk_len = FILL_W'(QWORDS_PER_BEAT) + FILL_W'(beat_flags);
    end
  end

  // shift out, then append behind the kept qwords
  always_comb begin
    for (int i = 0; i < RESIDUE_QWORDS; i++) begin
      residue_d[i] = '0;
      for (int shift = 0; shift <= QWORDS_PER_BEAT; shift++) begin
        if (consumed == FILL_W'(shift) && i + shift < RESIDUE_QWORDS) begin
          residue_d[i] = residue_q[i+shift];
        end
      end
      for (int c = 0; c < CHUNK_QWORDS; c++) begin
        if (produce && FILL_W'(i) == kept + FILL_W'(c) && FILL_W'(c) < chunk_len) begin
          residue_d[i] = chunk[c];
        end
      end
    end
    count_d = kept + (produce ? chunk_len : '0);
  end

  // code words only, the voted count qualifies them
  assign residue_en = produce || (consumed != '0);

  always_ff @(posedge clk) begin
    if (residue_en) begin
      residue_q <= residue_d;
    end
  end

  always_comb begin
    beats_left_d = beats_left_q;
    seg_vc_d     = seg_vc_q;
    seg_flags_d  = seg_flags_q;
    pad_d        = pad_q;
    if (seg_start) begin
      beats_left_d = ta_pk_desc.len - SEG_LEN_W'(1);
      seg_vc_d     = ta_pk_desc.vc;
      seg_flags_d  = ta_pk_desc.flags;
    end else if (seg_continue) begin
      beats_left_d = beats_left_q - SEG_LEN_W'(1);
    end
    if (rt_pk_take) begin
      if (rt_pk_beat_idx == FLIT_BEAT_W'(LAST_BEAT)) begin
        pad_d = 1'b0;
      end else if (count_q < take_qwords) begin
        pad_d = 1'b1;
      end
    end
  end

  always_comb begin
    state_d.count      = count_d;
    state_d.beats_left = beats_left_d;
    state_d.seg_vc     = seg_vc_d;
    state_d.seg_flags  = seg_flags_d;
    state_d.pad        = pad_d;
    if (fsm_cut) begin
      state_d.count      = '0;
      state_d.beats_left = '0;
      state_d.seg_vc     = seg_vc_q;
      state_d.seg_flags  = seg_flags_q;
      state_d.pad        = 1'b0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(pack_state_t))
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  assign count_q      = state_q.count;
  assign beats_left_q = state_q.beats_left;
  assign seg_vc_q     = state_q.seg_vc;
  assign seg_flags_q  = state_q.seg_flags;
  assign pad_q        = state_q.pad;

  // payload from flops, the zero code past the residue
  always_comb begin
    pk_rt_payload = '0;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      if (!pad_q && FILL_W'(q) < count_q) begin
        pk_rt_payload[q] = residue_q[q];
      end
    end
  end

  assign pk_rt_avail = count_q >= FILL_W'(QWORDS_PER_BEAT)
      || (count_q != '0 && beats_left_q == '0 && !ta_pk_valid);

  assign pk_reg_mismatch = |state_mismatch;

endmodule
