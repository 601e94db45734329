module ptd_axis_tx
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // stream input
    input  logic       [    BEAT_W-1:0] s_axis_tdata,
    input  logic       [BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic                        s_axis_tlast,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,
    // channel port
    output txc_offer_t                  br_ta_offer,
    output txc_beat_t                   br_pk_beat,
    input  logic                        ta_br_grant,
    input  logic       [ SEG_LEN_W-1:0] ta_br_grant_len,
    input  logic                        pk_br_pop,
    // control
    input  logic                        fsm_cut,
    input  logic                        fsm_failed,
    output logic                        br_reg_keep_error,
    output logic                        br_reg_corrected,
    output logic                        br_reg_uncorrectable,
    output logic                        br_reg_mismatch
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned CODE_BEAT_W = QWORDS_PER_BEAT * CODE_W;
  localparam int unsigned WINDOW = MAX_SEG_BEATS;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);

  typedef logic [PTR_W-1:0] ptr_t;

  // input side
  logic                       in_accept;
  logic                       in_store;
  logic                       in_packet_q;
  logic                       in_packet_next;
  logic                       in_drop_q;
  logic                       in_keep_ok;
  logic [     BYTE_CNT_W-1:0] in_high_byte;
  logic                       in_ready_q;
  logic                       keep_error_q;

  // buffer pointers
  ptr_t                       write_ptr_q;
  ptr_t                       visible_ptr_q;
  ptr_t                       grant_ptr_q;
  ptr_t                       fetch_ptr_q;
  ptr_t                       pop_ptr_q;
  ptr_t                       write_ptr_next;
  ptr_t                       pop_ptr_next;
  ptr_t                       fill_next;

  // per-beat flags
  logic [          DEPTH-1:0] beat_last_q;
  logic [     BYTE_CNT_W-1:0] beat_bytes_q      [DEPTH];

  // ram
  logic [    CODE_BEAT_W-1:0] ram_wr_code;
  logic [    CODE_BEAT_W-1:0] ram_rd_code;
  logic                       ram_rd_en;
  logic                       ram_rd_valid_q;

  // decode
  logic [         BEAT_W-1:0] dec_data;
  logic [QWORDS_PER_BEAT-1:0] dec_single;
  logic [QWORDS_PER_BEAT-1:0] dec_double;
  // verilator lint_off UNUSEDSIGNAL // ecc events have no port yet
  // verilator lint_on UNUSEDSIGNAL

  // output stage
  logic [         BEAT_W-1:0] stage_head_q;
  logic [         BEAT_W-1:0] stage_tail_q;
  logic [                1:0] stage_count_q;
  logic [                1:0] stage_room;
  logic                       stage_push;
  logic                       stage_load_head;
  logic                       stage_load_tail;

  // offer
  ptr_t                       offer_avail;
  logic [         WINDOW-1:0] offer_last;
  logic                       offer_found;
  logic [       WINDOW_W-1:0] offer_pos;
  logic [         ADDR_W-1:0] offer_eop_addr;
  logic                       offer_mid_q;
  logic                       grant_ends_packet;

  // keep rule and kept bytes
  always_comb begin
    in_high_byte = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (s_axis_tkeep[b]) begin
        in_high_byte = BYTE_CNT_W'(b);
      end
    end
  end

  assign in_keep_ok = s_axis_tlast ?
      (s_axis_tkeep != '0) && ((s_axis_tkeep & (s_axis_tkeep + 1'b1)) == '0) : (&s_axis_tkeep);

  // input handshake
  assign s_axis_tready = in_ready_q && !fsm_failed;
  assign in_accept = s_axis_tvalid && s_axis_tready;
  assign in_store = in_accept && !in_drop_q && !fsm_cut;
  assign in_packet_next = in_accept ? !s_axis_tlast : in_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q  <= 1'b0;
      in_drop_q    <= 1'b0;
      keep_error_q <= 1'b0;
    end else begin
      in_packet_q  <= in_packet_next;
      keep_error_q <= in_store && !in_keep_ok;
      if (fsm_cut) begin
        in_drop_q <= in_packet_next;
      end else if (in_accept && s_axis_tlast) begin
        in_drop_q <= 1'b0;
      end
    end
  end

  assign br_reg_keep_error = keep_error_q;

  // pointers
  // The offer trails the write pointer by one cycle. A beat is then counted only after its RAM read
  // has been issued, so a granted beat is always in the output stage by the cycle it can be popped.
  assign write_ptr_next = write_ptr_q + ptr_t'(in_store);
  assign pop_ptr_next = pop_ptr_q + ptr_t'(pk_br_pop);
  assign fill_next = write_ptr_next - pop_ptr_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q   <= '0;
      visible_ptr_q <= '0;
      grant_ptr_q   <= '0;
      pop_ptr_q     <= '0;
      in_ready_q    <= 1'b0;
    end else if (fsm_cut) begin
      write_ptr_q   <= '0;
      visible_ptr_q <= '0;
      grant_ptr_q   <= '0;
      pop_ptr_q     <= '0;
      in_ready_q    <= 1'b1;
    end else begin
      write_ptr_q   <= write_ptr_next;
      visible_ptr_q <= write_ptr_q;
      pop_ptr_q     <= pop_ptr_next;
      in_ready_q    <= fill_next < ptr_t'(DEPTH);
      if (ta_br_grant) begin
        grant_ptr_q <= grant_ptr_q + ptr_t'(ta_br_grant_len);
      end
    end
  end

  // per-beat flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_last_q <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        beat_bytes_q[i] <= '0;
      end
    end else if (in_store) begin
      beat_last_q[write_ptr_q[ADDR_W-1:0]]  <= s_axis_tlast;
      beat_bytes_q[write_ptr_q[ADDR_W-1:0]] <= in_high_byte;
    end
  end

  // protected storage
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_ecc
    ptd_secded_enc u_enc (
        .data(s_axis_tdata[q*QWORD_W+:QWORD_W]),
        .code(ram_wr_code[q*CODE_W+:CODE_W])
    );

    ptd_secded_dec u_dec (
        .code  (ram_rd_code[q*CODE_W+:CODE_W]),
        .data  (dec_data[q*QWORD_W+:QWORD_W]),
        .single(dec_single[q]),
        .double(dec_double[q])
    );
  end

  ptd_ram_2p #(
      .WORDS(DEPTH),
      .WIDTH(CODE_BEAT_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (in_store),
      .wr_addr(write_ptr_q[ADDR_W-1:0]),
      .wr_data(ram_wr_code),
      .rd_en  (ram_rd_en),
      .rd_addr(fetch_ptr_q[ADDR_W-1:0]),
      .rd_data(ram_rd_code)
  );

  // prefetch into the output stage
  // A read is issued only while the stage can take its data, counting the read in flight and
  // this cycle's pop, so two stage entries keep one beat per cycle flowing.
  assign stage_room = 2'd2 - stage_count_q - 2'(ram_rd_valid_q) + 2'(pk_br_pop);
  assign ram_rd_en  = (fetch_ptr_q != write_ptr_q) && (stage_room != 2'd0) && !fsm_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q    <= '0;
      ram_rd_valid_q <= 1'b0;
      stage_count_q  <= '0;
    end else if (fsm_cut) begin
      fetch_ptr_q    <= '0;
      ram_rd_valid_q <= 1'b0;
      stage_count_q  <= '0;
    end else begin
      fetch_ptr_q    <= fetch_ptr_q + ptr_t'(ram_rd_en);
      ram_rd_valid_q <= ram_rd_en;
      stage_count_q  <= stage_count_q + 2'(ram_rd_valid_q) - 2'(pk_br_pop);
    end
  end

  assign stage_push = ram_rd_valid_q && !fsm_cut;
  assign stage_load_head = pk_br_pop ? (stage_count_q == 2'd2) || stage_push :
      (stage_count_q == 2'd0) && stage_push;
  assign stage_load_tail = stage_push && ((stage_count_q == 2'd2) || (stage_count_q == 2'd1 && !pk_br_pop));

  always_ff @(posedge clk) begin
    if (stage_load_head) begin
      stage_head_q <= (stage_count_q == 2'd2) ? stage_tail_q : dec_data;
    end
    if (stage_load_tail) begin
      stage_tail_q <= dec_data;
    end
  end

  assign br_pk_beat.data = stage_head_q;
  assign br_pk_beat.flag = '0;

  // ecc events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      br_reg_corrected     <= 1'b0;
      br_reg_uncorrectable <= 1'b0;
    end else begin
      br_reg_corrected     <= ram_rd_valid_q && !fsm_cut && (|dec_single);
      br_reg_uncorrectable <= ram_rd_valid_q && !fsm_cut && (|dec_double);
    end
  end

  // offer window
  assign offer_avail = visible_ptr_q - grant_ptr_q;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      offer_last[i] = (ptr_t'(i) < offer_avail) &&
          beat_last_q[ADDR_W'(grant_ptr_q[ADDR_W-1:0] + ADDR_W'(i))];
    end
    offer_found = |offer_last;
    offer_pos   = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (offer_last[i]) begin
        offer_pos = WINDOW_W'(i);
      end
    end
  end

  assign offer_eop_addr = grant_ptr_q[ADDR_W-1:0] + ADDR_W'(offer_pos);

  always_comb begin
    br_ta_offer = '0;
    if (offer_found) begin
      br_ta_offer.held = SEG_LEN_W'(offer_pos) + 1'b1;
    end else if (offer_avail >= ptr_t'(WINDOW)) begin
      br_ta_offer.held = SEG_LEN_W'(WINDOW);
    end else begin
      br_ta_offer.held = SEG_LEN_W'(offer_avail);
    end
    br_ta_offer.eop_held   = offer_found;
    br_ta_offer.sop        = !offer_mid_q;
    br_ta_offer.last_bytes = offer_found ? beat_bytes_q[offer_eop_addr] : '0;
  end

  // packet position of the next grant
  assign grant_ends_packet = offer_found && (ta_br_grant_len == br_ta_offer.held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_mid_q <= 1'b0;
    end else if (fsm_cut) begin
      offer_mid_q <= 1'b0;
    end else if (ta_br_grant) begin
      offer_mid_q <= !grant_ends_packet;
    end
  end

  assign br_reg_mismatch = 1'b0;

endmodule
