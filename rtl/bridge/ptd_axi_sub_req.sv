module ptd_axi_sub_req
  import ptd_pkg::*;
#(
    parameter int unsigned HDR_CODE_W = 2 * CODE_W,
    parameter int unsigned ADDR_DEPTH = AXI_OUTSTANDING,
    parameter int unsigned W_DEPTH    = INGRESS_DEPTH,
    parameter int unsigned SEG_DEPTH  = 8
) (
    input  logic                                clk,
    input  ptd_pkg::rst_tree_t                  rst_n,
    // address and write data ingress
    input  logic               [  AXI_ID_W-1:0] axi_aw_id,
    input  logic               [           7:0] axi_aw_len,
    input  logic                                axi_aw_take,
    input  logic               [  AXI_ID_W-1:0] axi_ar_id,
    input  logic                                axi_ar_take,
    input  logic               [HDR_CODE_W-1:0] axi_aw_code,
    input  logic               [HDR_CODE_W-1:0] axi_ar_code,
    input  txc_beat_t                           axi_w_code,
    input  logic               [AXI_STRB_W-1:0] axi_w_strb,
    input  logic                                axi_w_last,
    input  logic                                axi_w_valid,
    output logic                                axi_w_ready_q,
    // outgoing channel port
    output txc_offer_t                          br_ta_offer,
    output txc_beat_t                           br_pk_beat,
    input  logic                                ta_br_grant,
    input  logic               [ SEG_LEN_W-1:0] ta_br_grant_len,
    input  logic                                pk_br_pop,
    // control
    input  logic                                cut,
    output logic                                reg_corrected,
    output logic                                reg_uncorrectable,
    output logic                                reg_mismatch
);

  localparam int unsigned ADDR_IDX_W = $clog2(ADDR_DEPTH);
  localparam int unsigned W_IDX_W = $clog2(W_DEPTH);
  localparam int unsigned SEG_IDX_W = $clog2(SEG_DEPTH);
  localparam int unsigned BURST_W = 9;
  localparam int unsigned BURST_SEQ_W = 7;
  localparam logic [BYTE_CNT_W-1:0] FULL_BEAT = '1;
  localparam int unsigned W_CODE_W = BEAT_CODE_W + CODE_W;

  typedef struct packed {
    logic                 read;
    logic                 header;
    logic [SEG_LEN_W-1:0] len;
  } seg_entry_t;

  typedef struct packed {
    logic [ADDR_IDX_W:0] wr;
    logic [ADDR_IDX_W:0] commit;
  } addr_ptr_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [7:0]          len;
  } aw_ctrl_t;

  typedef struct packed {
    txc_offer_t         port;
    logic               read;
    logic               header;
    logic [BURST_W-1:0] left_base;
  } offer_state_t;

  typedef struct packed {
    logic                 valid;
    logic [AXI_ID_W-1:0]  id;
    logic [BURST_W-1:0]   beats;
    logic                 one_segment;
    logic [SEG_LEN_W-1:0] clip;
  } write_head_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
  } read_head_t;

  typedef struct packed {
    logic [W_IDX_W:0] wr;
    logic [W_IDX_W:0] commit;
    logic [W_IDX_W:0] rd;
    logic [W_IDX_W:0] uncommitted;
    logic             ready;
  } w_state_t;

  typedef struct packed {
    logic [W_DEPTH-1:0] last;
    logic [W_DEPTH-1:0] partial;
  } w_side_t;

  typedef struct packed {
    logic [SEG_IDX_W:0]   wr;
    logic [SEG_IDX_W:0]   rd;
    logic [SEG_LEN_W-1:0] beat;
    logic                 full;
  } seg_state_t;

  typedef struct packed {
    logic                open;
    logic [BURST_W-1:0]  left;
    logic [AXI_ID_W-1:0] id;
    logic                prefer_read;
  } open_state_t;

  typedef struct packed {
    logic [BURST_SEQ_W-1:0] aw;
    logic [BURST_SEQ_W-1:0] w_out;
    logic [BURST_SEQ_W-1:0] drop;
  } burst_count_t;

  // address queues, the header beats are payload
  logic [HDR_CODE_W-1:0] aw_head_code_q, ar_head_code_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic aw_head_valid_q, ar_head_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_pop, ar_pop;
  logic [ADDR_DEPTH-1:0][AXI_ID_W-1:0] ar_id_q, ar_id_d;
  aw_ctrl_t [ADDR_DEPTH-1:0] aw_ctrl_q, aw_ctrl_d;

  // oldest ungranted request of each queue
  write_head_t write_head_q, write_head_d, write_stay, write_move;
  read_head_t read_head_q, read_head_d, read_stay, read_move;
  logic [ADDR_IDX_W-1:0] aw_commit_index, aw_move_index, ar_commit_index, ar_move_index;
  logic [ADDR_IDX_W:0] aw_wr_next, ar_wr_next;
  logic aw_commit_move, ar_commit_move;

  addr_ptr_t aw_ptr_q, aw_ptr_d, ar_ptr_q, ar_ptr_d;
  logic [ADDR_IDX_W:0] aw_wr_q, aw_commit_q;
  logic [ADDR_IDX_W:0] ar_wr_q, ar_commit_q;

  // write data queue, flag code above the data codes
  logic [W_CODE_W-1:0] w_head_code_q;
  logic w_head_valid_q;
  logic [W_DEPTH-1:0] w_last_q, w_partial_q;
  logic [W_IDX_W:0] w_wr_q, w_commit_q, w_rd_q;
  w_state_t w_state_q, w_state_d;
  w_side_t w_side_q, w_side_d;

  // committed segments
  seg_entry_t [SEG_DEPTH-1:0] seg_mem_q, seg_mem_d;
  logic [SEG_IDX_W:0] seg_wr_q, seg_rd_q;
  logic [SEG_LEN_W-1:0] seg_beat_q;
  seg_state_t seg_state_q, seg_state_d;

  // open write packet
  logic                open_q;
  logic [ BURST_W-1:0] open_left_q;
  logic [AXI_ID_W-1:0] open_id_q;
  logic                prefer_read_q;
  open_state_t open_state_q, open_state_d;

  // discard of failed write data
  logic [BURST_SEQ_W-1:0] aw_count_q, w_out_count_q, drop_count_q;
  burst_count_t burst_count_q, burst_count_d;

  logic [2:0] aw_ptr_mismatch, ar_ptr_mismatch, aw_ctrl_mismatch, ar_id_mismatch;
  logic [2:0] w_state_mismatch, w_side_mismatch, seg_mem_mismatch, seg_state_mismatch;
  logic [2:0] open_state_mismatch, burst_count_mismatch;
  logic [2:0] aw_queue_mismatch, ar_queue_mismatch, w_queue_mismatch;
  logic [2:0] write_head_mismatch, read_head_mismatch, offer_mismatch;
  offer_state_t offer_q, offer_d;
  logic [W_CODE_W-1:0] beat_code;
  logic aw_corrected, ar_corrected, w_corrected;
  logic aw_uncorrectable, ar_uncorrectable, w_uncorrectable;
  logic [BURST_SEQ_W-1:0] w_out_count_next, drop_count_next;
  logic dropping, w_out_last;

  logic aw_push, ar_push, w_push;
  logic seg_full;
  seg_entry_t seg_head;
  logic [W_IDX_W:0] w_uncommitted, w_used_next;
  logic w_ready_keep, w_ready_free;
  logic write_exists, write_header, write_eop, write_data, read_next_valid;
  logic [BURST_W-1:0] write_remaining, write_avail, open_left_base;
  logic [SEG_LEN_W-1:0] write_held;
  logic [MAX_SEG_BEATS-1:0] write_flags;
  logic grant_take, pop_take, pop_w, drop_w, w_grant;
  logic [BURST_W-1:0] open_left_next;
  logic [BURST_SEQ_W-1:0] aw_count_next;
  logic [W_IDX_W:0] w_commit_base, w_uncommitted_base;
  logic segment_closed, segment_end;
  logic [SEG_IDX_W:0] seg_count;
  logic [SEG_LEN_W-1:0] write_clip, write_count;
  logic write_one_segment, write_fits;

  assign aw_push = axi_aw_take && !cut;
  assign ar_push = axi_ar_take && !cut;
  assign w_push = axi_w_valid && axi_w_ready_q;

  assign seg_full = seg_state_q.full;
  assign seg_head = seg_mem_q[seg_rd_q[SEG_IDX_W-1:0]];

  // write offer
  assign dropping = drop_count_q != '0;
  assign w_uncommitted = w_state_q.uncommitted;

  always_comb begin
    write_header = 1'b0;
    write_exists = 1'b0;
    write_remaining = '0;
    if (open_q) begin
      write_exists = 1'b1;
      write_remaining = open_left_q;
    end else if (write_head_q.valid) begin
      write_exists = 1'b1;
      write_header = 1'b1;
      write_remaining = write_head_q.beats;
    end
    if (dropping) write_exists = 1'b0;
  end

  // The burst length is clipped to a segment before it meets the buffer count. The one-segment flag
  // marks a burst whose remaining beats, with the header, fit in one segment.
  always_comb begin
    if (open_q) begin
      write_one_segment = open_left_q <= BURST_W'(MAX_SEG_BEATS);
      write_clip = write_one_segment ? SEG_LEN_W'(open_left_q) : SEG_LEN_W'(MAX_SEG_BEATS);
    end else begin
      write_one_segment = write_head_q.one_segment;
      write_clip = write_head_q.clip;
    end
  end

  assign write_fits = w_uncommitted < (W_IDX_W + 1)'(write_clip);
  assign write_count = write_fits ? SEG_LEN_W'(w_uncommitted) : write_clip;
  assign write_avail = BURST_W'(write_count) + BURST_W'(write_header);
  assign write_held = (write_avail > BURST_W'(MAX_SEG_BEATS)) ? SEG_LEN_W'(MAX_SEG_BEATS) :
      SEG_LEN_W'(write_avail);
  assign write_eop = write_one_segment && !write_fits;
  assign write_data = w_uncommitted != '0;

  always_comb begin
    for (int j = 0; j < MAX_SEG_BEATS; j++) begin
      logic [W_IDX_W-1:0] index;
      index = w_commit_q[W_IDX_W-1:0] + W_IDX_W'(j) - W_IDX_W'(write_header);
      write_flags[j] = (SEG_LEN_W'(j) < write_held) && !(write_header && j == 0) &&
          w_partial_q[index];
    end
  end

  // read offer, after a write segment or while the write holds no W beat
  // A write that holds W beats is offered with what it holds, so a paused burst never keeps its
  // beats back, and the turn after each write segment lets a read pass a burst that waits on it.
  function automatic offer_state_t offer_pick(logic read_valid, logic [AXI_ID_W-1:0] read_id,
                                              logic prefer_read, logic full);
    offer_state_t pick;
    logic read, write;
    write = write_exists && !full;
    read = read_valid && !full && (!write || prefer_read || !write_data);
    pick = '0;
    pick.port.last_bytes = FULL_BEAT;
    if (read) begin
      pick.read = 1'b1;
      pick.port.held = SEG_LEN_W'(1);
      pick.port.eop_held = 1'b1;
      pick.port.sop = 1'b1;
      pick.port.id = read_id;
      pick.port.kind = KIND_READ;
    end else if (write) begin
      pick.header = write_header;
      pick.left_base = write_remaining + BURST_W'(write_header);
      pick.port.held = write_held;
      pick.port.eop_held = write_eop;
      pick.port.sop = write_header;
      pick.port.flag_mask = write_flags;
      pick.port.id = write_header ? write_head_q.id : open_id_q;
      pick.port.kind = KIND_WRITE;
    end
    return pick;
  endfunction

  // registered offer
  // The offer is formed from this cycle's state and shown in the next one. After the grant of a
  // read it is formed from the next AR and the state that this grant leaves. Any other grant, or a
  // cut, empties it for one cycle, in which it is formed again from the state that the grant left.
  // The grant therefore steers only flops. Until a grant a push only adds beats and a pop only frees
  // room, so a registered offer never claims more than is held. Pushes of this cycle are left out,
  // because a word reaches its output stage three cycles after its push.
  assign seg_count = seg_wr_q - seg_rd_q;
  assign read_next_valid = ar_commit_q + 1'b1 != ar_wr_q;

  always_comb begin
    offer_d = offer_pick(read_head_q.valid, read_head_q.id, prefer_read_q, seg_full);
    if (cut) begin
      offer_d = '0;
    end else if (grant_take) begin
      offer_d = '0;
      if (offer_q.read) begin
        offer_d = offer_pick(
          read_next_valid,
          ar_id_q[ar_move_index],
          1'b0,
          seg_count == (SEG_IDX_W + 1)'(SEG_DEPTH - 1)
        );
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(offer_state_t))
  ) u_offer (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (offer_d),
      .q       (offer_q),
      .mismatch(offer_mismatch)
  );

  assign br_ta_offer = offer_q.port;

  assign grant_take = ta_br_grant && !cut;
  assign pop_take = pk_br_pop && !cut;

  // Bases that do not depend on the grant come from the registered offer, so the late grant length
  // meets one subtraction. The packet closes exactly when all held beats of its end are granted.
  assign open_left_base = offer_q.left_base;
  assign open_left_next = open_left_base - BURST_W'(ta_br_grant_len);
  assign segment_closed = offer_q.port.eop_held && ta_br_grant_len == offer_q.port.held;
  assign w_commit_base = w_commit_q - (W_IDX_W + 1)'(offer_q.header);
  assign w_uncommitted_base = w_uncommitted + (W_IDX_W + 1)'(w_push) +
      (W_IDX_W + 1)'(offer_q.header);

  // head committed beat
  assign pop_w = pop_take && !seg_head.read && !(seg_head.header && seg_beat_q == '0);
  // a dropped beat must have reached the stage, like a popped one
  assign drop_w = dropping && w_head_valid_q;

  // head select from the output stages
  // the unused header qwords and flags are zero, which is their code word
  always_comb begin
    beat_code = '0;
    if (seg_head.read) begin
      beat_code[HDR_CODE_W-1:0] = ar_head_code_q;
    end else if (seg_head.header && seg_beat_q == '0) begin
      beat_code[HDR_CODE_W-1:0] = aw_head_code_q;
    end else begin
      beat_code = w_head_code_q;
    end
  end

  assign {br_pk_beat.flag, br_pk_beat.data} = beat_code;

  assign reg_corrected = aw_corrected || ar_corrected || w_corrected;
  assign reg_uncorrectable = aw_uncorrectable || ar_uncorrectable || w_uncorrectable;

  // address queue pointers
  assign aw_commit_move = grant_take && offer_q.header;
  assign ar_commit_move = grant_take && offer_q.read;
  assign aw_wr_next = aw_wr_q + (ADDR_IDX_W + 1)'(aw_push);
  assign ar_wr_next = ar_wr_q + (ADDR_IDX_W + 1)'(ar_push);

  always_comb begin
    aw_ptr_d = aw_ptr_q;
    ar_ptr_d = ar_ptr_q;
    if (cut) begin
      aw_ptr_d = '0;
      ar_ptr_d = '0;
    end else begin
      aw_ptr_d.wr = aw_wr_next;
      ar_ptr_d.wr = ar_wr_next;
      if (ar_commit_move) ar_ptr_d.commit = ar_commit_q + 1'b1;
      if (aw_commit_move) aw_ptr_d.commit = aw_commit_q + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(addr_ptr_t))
  ) u_aw_ptr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (aw_ptr_d),
      .q       (aw_ptr_q),
      .mismatch(aw_ptr_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(addr_ptr_t))
  ) u_ar_ptr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ar_ptr_d),
      .q       (ar_ptr_q),
      .mismatch(ar_ptr_mismatch)
  );

  assign aw_wr_q = aw_ptr_q.wr;
  assign aw_commit_q = aw_ptr_q.commit;
  assign ar_wr_q = ar_ptr_q.wr;
  assign ar_commit_q = ar_ptr_q.commit;

  // id and length steer the offer, so they are voted beside the header beats
  // The next values change only on a push, because the head lookup reads them and a full queue
  // has its write slot at the commit slot.
  always_comb begin
    aw_ctrl_d = aw_ctrl_q;
    ar_id_d   = ar_id_q;
    if (aw_push) aw_ctrl_d[aw_wr_q[ADDR_IDX_W-1:0]] = '{id: axi_aw_id, len: axi_aw_len};
    if (ar_push) ar_id_d[ar_wr_q[ADDR_IDX_W-1:0]] = axi_ar_id;
  end

  ptd_tmr_reg #(
      .WIDTH(ADDR_DEPTH * $bits(aw_ctrl_t))
  ) u_aw_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (aw_push),
      .d       (aw_ctrl_d),
      .q       (aw_ctrl_q),
      .mismatch(aw_ctrl_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(ADDR_DEPTH * AXI_ID_W)
  ) u_ar_id (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (ar_push),
      .d       (ar_id_d),
      .q       (ar_id_q),
      .mismatch(ar_id_mismatch)
  );

  function automatic write_head_t write_entry(logic valid, aw_ctrl_t ctrl);
    write_head_t entry;
    entry.valid = valid;
    entry.id = ctrl.id;
    entry.beats = BURST_W'(ctrl.len) + 1'b1;
    entry.one_segment = ctrl.len < 8'(MAX_SEG_BEATS - 1);
    entry.clip = (ctrl.len < 8'(MAX_SEG_BEATS)) ? SEG_LEN_W'(ctrl.len + 1'b1) :
        SEG_LEN_W'(MAX_SEG_BEATS);
    return entry;
  endfunction

  // The oldest ungranted request is looked up ahead, at the commit pointer and one past it, and
  // the grant only picks one of the two. This keeps the 32-entry lookup out of the offer.
  assign aw_commit_index = aw_commit_q[ADDR_IDX_W-1:0];
  assign aw_move_index   = aw_commit_index + 1'b1;
  assign ar_commit_index = ar_commit_q[ADDR_IDX_W-1:0];
  assign ar_move_index   = ar_commit_index + 1'b1;

  always_comb begin
    write_stay = write_entry(aw_commit_q != aw_wr_next, aw_ctrl_d[aw_commit_index]);
    write_move = write_entry(aw_commit_q + 1'b1 != aw_wr_next, aw_ctrl_d[aw_move_index]);
    read_stay  = '{valid: ar_commit_q != ar_wr_next, id: ar_id_d[ar_commit_index]};
    read_move  = '{valid: ar_commit_q + 1'b1 != ar_wr_next, id: ar_id_d[ar_move_index]};
  end

  always_comb begin
    if (cut) begin
      write_head_d = '0;
      read_head_d  = '0;
    end else begin
      write_head_d = aw_commit_move ? write_move : write_stay;
      read_head_d  = ar_commit_move ? read_move : read_stay;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(write_head_t))
  ) u_write_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (write_head_d),
      .q       (write_head_q),
      .mismatch(write_head_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(read_head_t))
  ) u_read_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (read_head_d),
      .q       (read_head_q),
      .mismatch(read_head_mismatch)
  );

  // header code words
  assign aw_pop = pop_take && !seg_head.read && seg_head.header && seg_beat_q == '0;
  assign ar_pop = pop_take && seg_head.read;

  ptd_axi_sub_stage #(
      .WORDS(ADDR_DEPTH),
      .WIDTH(HDR_CODE_W)
  ) u_aw_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .push             (aw_push),
      .push_ptr         (aw_wr_q),
      .push_code        (axi_aw_code),
      .pop              (aw_pop),
      .flush            (cut),
      .head_code_q      (aw_head_code_q),
      .head_valid_q     (aw_head_valid_q),
      .reg_corrected    (aw_corrected),
      .reg_uncorrectable(aw_uncorrectable),
      .reg_mismatch     (aw_queue_mismatch)
  );

  ptd_axi_sub_stage #(
      .WORDS(ADDR_DEPTH),
      .WIDTH(HDR_CODE_W)
  ) u_ar_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .push             (ar_push),
      .push_ptr         (ar_wr_q),
      .push_code        (axi_ar_code),
      .pop              (ar_pop),
      .flush            (cut),
      .head_code_q      (ar_head_code_q),
      .head_valid_q     (ar_head_valid_q),
      .reg_corrected    (ar_corrected),
      .reg_uncorrectable(ar_uncorrectable),
      .reg_mismatch     (ar_queue_mismatch)
  );

  // write data queue
  // the pop only selects between two compares
  always_comb begin
    w_used_next = w_wr_q - w_rd_q;
    if (w_push) w_used_next = w_used_next + 1'b1;
    w_ready_keep = w_used_next < (W_IDX_W + 1)'(W_DEPTH);
    w_ready_free = w_used_next <= (W_IDX_W + 1)'(W_DEPTH);
  end

  // The late grant selects last. No write is offered while bursts are dropped, so a write grant
  // never meets a drop.
  assign w_grant = grant_take && !offer_q.read;

  always_comb begin
    w_state_d = w_state_q;
    w_state_d.ready = (pop_w || drop_w) ? w_ready_free : w_ready_keep;
    if (w_push) w_state_d.wr = w_wr_q + 1'b1;
    w_state_d.uncommitted = w_uncommitted + (W_IDX_W + 1)'(w_push);
    if (w_grant) begin
      w_state_d.commit = w_commit_base + (W_IDX_W + 1)'(ta_br_grant_len);
      w_state_d.uncommitted = w_uncommitted_base - (W_IDX_W + 1)'(ta_br_grant_len);
    end else if (cut) begin
      w_state_d.commit = w_rd_q + (W_IDX_W + 1)'(drop_w);
      w_state_d.uncommitted = w_used_next - (W_IDX_W + 1)'(drop_w);
    end else if (drop_w) begin
      w_state_d.commit = w_commit_q + 1'b1;
      w_state_d.uncommitted = w_uncommitted + (W_IDX_W + 1)'(w_push) - 1'b1;
    end
    if (pop_w || drop_w) w_state_d.rd = w_rd_q + 1'b1;
  end

  always_comb begin
    w_side_d = w_side_q;
    w_side_d.last[w_wr_q[W_IDX_W-1:0]] = axi_w_last;
    w_side_d.partial[w_wr_q[W_IDX_W-1:0]] = !(&axi_w_strb);
  end

  ptd_tmr_reg #(
      .WIDTH($bits(w_state_t))
  ) u_w_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (w_state_d),
      .q       (w_state_q),
      .mismatch(w_state_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(w_side_t))
  ) u_w_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (w_push),
      .d       (w_side_d),
      .q       (w_side_q),
      .mismatch(w_side_mismatch)
  );

  assign w_wr_q = w_state_q.wr;
  assign w_commit_q = w_state_q.commit;
  assign w_rd_q = w_state_q.rd;
  assign axi_w_ready_q = w_state_q.ready;
  assign w_last_q = w_side_q.last;
  assign w_partial_q = w_side_q.partial;

  ptd_axi_sub_stage #(
      .WORDS(W_DEPTH),
      .WIDTH(W_CODE_W)
  ) u_w_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .push             (w_push),
      .push_ptr         (w_wr_q),
      .push_code        ({axi_w_code.flag, axi_w_code.data}),
      .pop              (pop_w || drop_w),
      .flush            (1'b0),
      .head_code_q      (w_head_code_q),
      .head_valid_q     (w_head_valid_q),
      .reg_corrected    (w_corrected),
      .reg_uncorrectable(w_uncorrectable),
      .reg_mismatch     (w_queue_mismatch)
  );

  // write bursts accepted and retired, for the discard after a cut
  assign aw_count_next = aw_count_q + BURST_SEQ_W'(axi_aw_take);
  assign w_out_last = (pop_w || drop_w) && w_last_q[w_rd_q[W_IDX_W-1:0]];
  assign w_out_count_next = w_out_count_q + BURST_SEQ_W'(w_out_last);

  always_comb begin
    drop_count_next = drop_count_q - BURST_SEQ_W'(drop_w && w_out_last);
    if (cut) drop_count_next = aw_count_next - w_out_count_next;
  end

  always_comb begin
    burst_count_d.aw = aw_count_next;
    burst_count_d.w_out = w_out_count_next;
    burst_count_d.drop = drop_count_next;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(burst_count_t))
  ) u_burst_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (burst_count_d),
      .q       (burst_count_q),
      .mismatch(burst_count_mismatch)
  );

  assign aw_count_q = burst_count_q.aw;
  assign w_out_count_q = burst_count_q.w_out;
  assign drop_count_q = burst_count_q.drop;

  // segment order
  always_comb begin
    seg_mem_d = seg_mem_q;
    seg_mem_d[seg_wr_q[SEG_IDX_W-1:0]] = '{
        read: offer_q.read,
        header: offer_q.header,
        len: ta_br_grant_len
    };
  end

  ptd_tmr_reg #(
      .WIDTH(SEG_DEPTH * $bits(seg_entry_t))
  ) u_seg_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (grant_take),
      .d       (seg_mem_d),
      .q       (seg_mem_q),
      .mismatch(seg_mem_mismatch)
  );

  // segment order queue full after this cycle
  assign segment_end = pop_take && seg_beat_q + 1'b1 == seg_head.len;

  // open packet and segment position
  always_comb begin
    open_state_d = open_state_q;
    seg_state_d  = seg_state_q;
    if (cut) begin
      open_state_d.open = 1'b0;
      open_state_d.left = '0;
      seg_state_d = '0;
    end else begin
      if (grant_take) begin
        open_state_d.prefer_read = !offer_q.read;
        seg_state_d.wr = seg_wr_q + 1'b1;
      end
      if (grant_take && !segment_end) begin
        seg_state_d.full = seg_count == (SEG_IDX_W + 1)'(SEG_DEPTH - 1);
      end else if (grant_take || segment_end) begin
        seg_state_d.full = 1'b0;
      end
      if (grant_take && !offer_q.read) begin
        open_state_d.open = !segment_closed;
        open_state_d.left = open_left_next;
        if (offer_q.header) open_state_d.id = offer_q.port.id;
      end
      if (pop_take) begin
        if (segment_end) begin
          seg_state_d.beat = '0;
          seg_state_d.rd   = seg_rd_q + 1'b1;
        end else begin
          seg_state_d.beat = seg_beat_q + 1'b1;
        end
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(open_state_t))
  ) u_open_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (cut || grant_take),
      .d       (open_state_d),
      .q       (open_state_q),
      .mismatch(open_state_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(seg_state_t))
  ) u_seg_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (cut || grant_take || pop_take),
      .d       (seg_state_d),
      .q       (seg_state_q),
      .mismatch(seg_state_mismatch)
  );

  assign open_q = open_state_q.open;
  assign open_left_q = open_state_q.left;
  assign open_id_q = open_state_q.id;
  assign prefer_read_q = open_state_q.prefer_read;
  assign seg_wr_q = seg_state_q.wr;
  assign seg_rd_q = seg_state_q.rd;
  assign seg_beat_q = seg_state_q.beat;

  assign reg_mismatch = |{
      aw_ptr_mismatch,
      ar_ptr_mismatch,
      aw_ctrl_mismatch,
      ar_id_mismatch,
      w_state_mismatch,
      w_side_mismatch,
      seg_mem_mismatch,
      seg_state_mismatch,
      open_state_mismatch,
      burst_count_mismatch,
      aw_queue_mismatch,
      ar_queue_mismatch,
      w_queue_mismatch,
      write_head_mismatch,
      read_head_mismatch,
      offer_mismatch
  };

endmodule
