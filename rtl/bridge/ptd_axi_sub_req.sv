module ptd_axi_sub_req
  import ptd_pkg::*;
#(
    parameter int unsigned ADDR_DEPTH = AXI_OUTSTANDING,
    parameter int unsigned W_DEPTH    = INGRESS_DEPTH,
    parameter int unsigned SEG_DEPTH  = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // address and write data ingress
    /* verilator lint_off UNUSEDSIGNAL */  // reserved header bits are not stored
    input  mm_hdr_t                     axi_aw_hdr,
    input  logic                        axi_aw_take,
    input  mm_hdr_t                     axi_ar_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        axi_ar_take,
    input  logic       [AXI_DATA_W-1:0] axi_w_data,
    input  logic       [AXI_STRB_W-1:0] axi_w_strb,
    input  logic                        axi_w_last,
    input  logic                        axi_w_valid,
    output logic                        axi_w_ready_q,
    // outgoing channel port
    output txc_offer_t                  br_ta_offer,
    output txc_beat_t                   br_pk_beat,
    input  logic                        ta_br_grant,
    input  logic       [ SEG_LEN_W-1:0] ta_br_grant_len,
    input  logic                        pk_br_pop,
    // control
    input  logic                        fsm_cut,
    input  logic                        fsm_failed
);

  localparam int unsigned ADDR_IDX_W = $clog2(ADDR_DEPTH);
  localparam int unsigned W_IDX_W = $clog2(W_DEPTH);
  localparam int unsigned SEG_IDX_W = $clog2(SEG_DEPTH);
  localparam int unsigned BURST_W = 9;
  localparam int unsigned BURST_SEQ_W = 7;
  localparam logic [BYTE_CNT_W-1:0] FULL_BEAT = '1;
  localparam int unsigned HDR_USED_W = 2 + AXI_ID_W + 4 + 4 + 3 + 4 + 1 + 2 + 3 + 8 + AXI_ADDR_W;

  typedef struct packed {
    logic                 read;
    logic                 header;
    logic [SEG_LEN_W-1:0] len;
  } seg_entry_t;

  // address queues
  logic [HDR_USED_W-1:0] aw_mem_q[ADDR_DEPTH];
  logic [HDR_USED_W-1:0] ar_mem_q[ADDR_DEPTH];
  mm_hdr_t aw_pop_hdr, ar_pop_hdr;
  /* verilator lint_off UNUSEDSIGNAL */  // only the id and length are needed here
  mm_hdr_t write_hdr, ar_commit_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ADDR_IDX_W:0] aw_wr_q, aw_commit_q, aw_rd_q;
  logic [ADDR_IDX_W:0] ar_wr_q, ar_commit_q, ar_rd_q;

  // write data queue
  logic [AXI_DATA_W-1:0] w_data_q[W_DEPTH];
  logic [AXI_STRB_W-1:0] w_strb_q[W_DEPTH];
  logic [W_DEPTH-1:0] w_last_q, w_partial_q;
  logic [W_IDX_W:0] w_wr_q, w_commit_q, w_rd_q;

  // committed segments
  seg_entry_t seg_mem_q[SEG_DEPTH];
  logic [SEG_IDX_W:0] seg_wr_q, seg_rd_q;
  logic [SEG_LEN_W-1:0] seg_beat_q;

  // open write packet
  logic                 open_q;
  logic [  BURST_W-1:0] open_left_q;
  logic [ AXI_ID_W-1:0] open_id_q;
  logic                 prefer_read_q;

  // discard of failed write data
  logic [BURST_SEQ_W-1:0] aw_count_q, w_out_count_q, drop_count_q;
  logic [BURST_SEQ_W-1:0] w_out_count_next, drop_count_next;
  logic dropping, w_out_last;

  logic aw_push, ar_push, w_push;
  logic seg_full;
  seg_entry_t seg_head;
  logic [W_IDX_W:0] w_uncommitted, w_held_count, w_used_next;
  logic write_exists, write_header, write_eop, write_whole, read_exists, offer_read;
  logic [BURST_W-1:0] write_remaining, write_avail;
  logic [SEG_LEN_W-1:0] write_held;
  logic [MAX_SEG_BEATS-1:0] write_flags;
  logic grant_take, pop_take, pop_w, drop_w;
  logic [BURST_W-1:0] open_left_next;
  logic [BURST_SEQ_W-1:0] aw_count_next;

  assign aw_push = axi_aw_take && !fsm_failed && !fsm_cut;
  assign ar_push = axi_ar_take && !fsm_failed && !fsm_cut;
  assign w_push = axi_w_valid && axi_w_ready_q;

  assign seg_full = (seg_wr_q - seg_rd_q) == (SEG_IDX_W + 1)'(SEG_DEPTH);
  assign seg_head = seg_mem_q[seg_rd_q[SEG_IDX_W-1:0]];

  // write offer
  assign dropping = drop_count_q != '0;
  assign w_uncommitted = w_wr_q - w_commit_q;
  assign write_hdr = mm_hdr_t'(aw_mem_q[aw_commit_q[ADDR_IDX_W-1:0]]);
  assign ar_commit_hdr = mm_hdr_t'(ar_mem_q[ar_commit_q[ADDR_IDX_W-1:0]]);
  assign aw_pop_hdr = mm_hdr_t'(aw_mem_q[aw_rd_q[ADDR_IDX_W-1:0]]);
  assign ar_pop_hdr = mm_hdr_t'(ar_mem_q[ar_rd_q[ADDR_IDX_W-1:0]]);

  always_comb begin
    write_header = 1'b0;
    write_exists = 1'b0;
    write_remaining = '0;
    if (open_q) begin
      write_exists = 1'b1;
      write_remaining = open_left_q;
    end else if (aw_commit_q != aw_wr_q) begin
      write_exists = 1'b1;
      write_header = 1'b1;
      write_remaining = BURST_W'(write_hdr.len) + 1'b1;
    end
    if (dropping || seg_full) write_exists = 1'b0;
  end

  assign w_held_count = (BURST_W'(w_uncommitted) < write_remaining) ? w_uncommitted :
      (W_IDX_W + 1)'(write_remaining);
  assign write_avail = BURST_W'(w_held_count) + BURST_W'(write_header);
  assign write_held = (write_avail > BURST_W'(MAX_SEG_BEATS)) ? SEG_LEN_W'(MAX_SEG_BEATS) :
      SEG_LEN_W'(write_avail);
  assign write_eop = (BURST_W'(w_held_count) == write_remaining) &&
      (write_avail <= BURST_W'(MAX_SEG_BEATS));
  assign write_whole = (write_held == SEG_LEN_W'(MAX_SEG_BEATS)) || write_eop;

  always_comb begin
    for (int j = 0; j < MAX_SEG_BEATS; j++) begin
      logic [W_IDX_W-1:0] index;
      index = w_commit_q[W_IDX_W-1:0] + W_IDX_W'(j) - W_IDX_W'(write_header);
      write_flags[j] = (SEG_LEN_W'(j) < write_held) && !(write_header && j == 0) &&
          w_partial_q[index];
    end
  end

  // read offer, preferred after a write segment or while the write waits for data
  assign read_exists = (ar_commit_q != ar_wr_q) && !seg_full;
  assign offer_read  = read_exists && (!write_exists || prefer_read_q || !write_whole);

  always_comb begin
    br_ta_offer = '0;
    br_ta_offer.last_bytes = FULL_BEAT;
    if (offer_read) begin
      br_ta_offer.held = SEG_LEN_W'(1);
      br_ta_offer.eop_held = 1'b1;
      br_ta_offer.sop = 1'b1;
      br_ta_offer.id = ar_commit_hdr.id;
      br_ta_offer.kind = KIND_READ;
    end else if (write_exists) begin
      br_ta_offer.held = write_held;
      br_ta_offer.eop_held = write_eop;
      br_ta_offer.sop = write_header;
      br_ta_offer.flag_mask = write_flags;
      br_ta_offer.id = write_header ? write_hdr.id : open_id_q;
      br_ta_offer.kind = KIND_WRITE;
    end
  end

  assign grant_take = ta_br_grant && !fsm_cut;
  assign pop_take   = pk_br_pop && !fsm_cut;

  always_comb begin
    if (write_header) open_left_next = write_remaining - BURST_W'(ta_br_grant_len) + 1'b1;
    else open_left_next = write_remaining - BURST_W'(ta_br_grant_len);
  end

  // head committed beat
  assign pop_w  = pop_take && !seg_head.read && !(seg_head.header && seg_beat_q == '0);
  assign drop_w = dropping && (w_rd_q != w_wr_q);

  always_comb begin
    br_pk_beat = '0;
    if (seg_head.read) begin
      br_pk_beat.data = ar_pop_hdr;
    end else if (seg_head.header && seg_beat_q == '0) begin
      br_pk_beat.data = aw_pop_hdr;
    end else begin
      br_pk_beat.data = w_data_q[w_rd_q[W_IDX_W-1:0]];
      br_pk_beat.flag[AXI_STRB_W-1:0] = w_strb_q[w_rd_q[W_IDX_W-1:0]];
      br_pk_beat.flag[AXI_STRB_W+2] = w_last_q[w_rd_q[W_IDX_W-1:0]];
    end
  end

  // address queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_q <= '0;
      aw_commit_q <= '0;
      aw_rd_q <= '0;
      ar_wr_q <= '0;
      ar_commit_q <= '0;
      ar_rd_q <= '0;
    end else if (fsm_cut) begin
      aw_wr_q <= '0;
      aw_commit_q <= '0;
      aw_rd_q <= '0;
      ar_wr_q <= '0;
      ar_commit_q <= '0;
      ar_rd_q <= '0;
    end else begin
      if (aw_push) aw_wr_q <= aw_wr_q + 1'b1;
      if (ar_push) ar_wr_q <= ar_wr_q + 1'b1;
      if (grant_take && offer_read) ar_commit_q <= ar_commit_q + 1'b1;
      if (grant_take && !offer_read && write_header) aw_commit_q <= aw_commit_q + 1'b1;
      if (pop_take && seg_head.read) ar_rd_q <= ar_rd_q + 1'b1;
      if (pop_take && !seg_head.read && seg_head.header && seg_beat_q == '0) begin
        aw_rd_q <= aw_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) aw_mem_q[aw_wr_q[ADDR_IDX_W-1:0]] <= axi_aw_hdr[HDR_USED_W-1:0];
    if (ar_push) ar_mem_q[ar_wr_q[ADDR_IDX_W-1:0]] <= axi_ar_hdr[HDR_USED_W-1:0];
  end

  // write data queue
  always_comb begin
    w_used_next = w_wr_q - w_rd_q;
    if (w_push) w_used_next = w_used_next + 1'b1;
    if (pop_w || drop_w) w_used_next = w_used_next - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_wr_q <= '0;
      w_commit_q <= '0;
      w_rd_q <= '0;
      w_last_q <= '0;
      w_partial_q <= '0;
      axi_w_ready_q <= 1'b0;
    end else begin
      axi_w_ready_q <= w_used_next < (W_IDX_W + 1)'(W_DEPTH);
      if (w_push) begin
        w_wr_q <= w_wr_q + 1'b1;
        w_last_q[w_wr_q[W_IDX_W-1:0]] <= axi_w_last;
        w_partial_q[w_wr_q[W_IDX_W-1:0]] <= !(&axi_w_strb);
      end
      if (fsm_cut) begin
        w_commit_q <= w_rd_q + (W_IDX_W + 1)'(drop_w);
      end else if (drop_w) begin
        w_commit_q <= w_commit_q + 1'b1;
      end else if (grant_take && !offer_read) begin
        w_commit_q <= w_commit_q + (W_IDX_W + 1)'(ta_br_grant_len) - (W_IDX_W + 1)'(write_header);
      end
      if (pop_w || drop_w) w_rd_q <= w_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_push) begin
      w_data_q[w_wr_q[W_IDX_W-1:0]] <= axi_w_data;
      w_strb_q[w_wr_q[W_IDX_W-1:0]] <= axi_w_strb;
    end
  end

  // write bursts accepted and retired, for the discard after a cut
  assign aw_count_next = aw_count_q + BURST_SEQ_W'(axi_aw_take);
  assign w_out_last = (pop_w || drop_w) && w_last_q[w_rd_q[W_IDX_W-1:0]];
  assign w_out_count_next = w_out_count_q + BURST_SEQ_W'(w_out_last);

  always_comb begin
    drop_count_next = drop_count_q - BURST_SEQ_W'(drop_w && w_out_last);
    if (fsm_failed && axi_aw_take) drop_count_next = drop_count_next + 1'b1;
    if (fsm_cut) drop_count_next = aw_count_next - w_out_count_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_out_count_q <= '0;
      drop_count_q <= '0;
    end else begin
      aw_count_q <= aw_count_next;
      w_out_count_q <= w_out_count_next;
      drop_count_q <= drop_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SEG_DEPTH; i++) seg_mem_q[i] <= '0;
    end else if (grant_take) begin
      seg_mem_q[seg_wr_q[SEG_IDX_W-1:0]] <= '{
          read: offer_read,
          header: !offer_read && write_header,
          len: ta_br_grant_len
      };
    end
  end

  // open packet and segment order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_left_q <= '0;
      open_id_q <= '0;
      prefer_read_q <= 1'b0;
      seg_wr_q <= '0;
      seg_rd_q <= '0;
      seg_beat_q <= '0;
    end else if (fsm_cut) begin
      open_q <= 1'b0;
      open_left_q <= '0;
      seg_wr_q <= '0;
      seg_rd_q <= '0;
      seg_beat_q <= '0;
    end else begin
      if (grant_take) begin
        prefer_read_q <= !offer_read;
        seg_wr_q <= seg_wr_q + 1'b1;
      end
      if (grant_take && !offer_read) begin
        open_q <= open_left_next != '0;
        open_left_q <= open_left_next;
        if (write_header) open_id_q <= write_hdr.id;
      end
      if (pop_take) begin
        if (seg_beat_q + 1'b1 == seg_head.len) begin
          seg_beat_q <= '0;
          seg_rd_q   <= seg_rd_q + 1'b1;
        end else begin
          seg_beat_q <= seg_beat_q + 1'b1;
        end
      end
    end
  end

endmodule
