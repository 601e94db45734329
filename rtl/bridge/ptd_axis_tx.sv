module ptd_axis_tx
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH
) (
    input  logic                                clk,
    input  ptd_pkg::rst_tree_t                  rst_n,
    // stream input
    input  logic               [    BEAT_W-1:0] s_axis_tdata,
    input  logic               [BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic                                s_axis_tlast,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    // channel port
    output txc_offer_t                          br_ta_offer,
    output txc_beat_t                           br_pk_beat,
    input  logic                                ta_br_grant,
    input  logic               [ SEG_LEN_W-1:0] ta_br_grant_len,
    input  logic                                pk_br_pop,
    // control
    input  logic                                fsm_cut,
    input  logic                                fsm_failed,
    output logic                                br_reg_keep_error,
    output logic                                br_reg_corrected,
    output logic                                br_reg_uncorrectable,
    output logic                                br_fsm_loss,
    output logic                                br_reg_mismatch
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned RAM_HALVES = 2;
  localparam int unsigned HALF_QWORDS = QWORDS_PER_BEAT / RAM_HALVES;
  localparam int unsigned HALF_W = HALF_QWORDS * CODE_W;
  localparam int unsigned WINDOW = MAX_SEG_BEATS;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic packet;
    logic drop;
    logic keep_error;
  } input_state_t;

  typedef struct packed {
    ptr_t write;
    ptr_t grant;
    ptr_t pop;
    logic ready;
  } pointer_state_t;

  typedef struct packed {
    ptr_t       fetch;
    logic       read_valid;
    logic [1:0] stage_count;
  } fetch_state_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
  } ecc_event_t;

  // input side
  logic                                                 in_accept;
  logic                                                 in_store;
  logic                                                 in_packet_next;
  logic                                                 in_keep_ok;
  logic           [     BYTE_CNT_W-1:0]                 in_high_byte;
  input_state_t                                         input_q;
  input_state_t                                         input_next;

  // buffer pointers
  pointer_state_t                                       pointer_q;
  pointer_state_t                                       pointer_next;
  ptr_t                                                 write_ptr_next;
  ptr_t                                                 pop_ptr_next;
  ptr_t                                                 fill_next;
  ptr_t                                                 grant_ptr_next;

  // per-beat side fields
  logic           [          DEPTH-1:0]                 beat_last_q;
  logic           [          DEPTH-1:0]                 beat_last_next;
  logic           [          DEPTH-1:0][BYTE_CNT_W-1:0] beat_bytes_q;
  logic           [          DEPTH-1:0][BYTE_CNT_W-1:0] beat_bytes_next;

  // ram
  beat_code_t                                           in_code;
  beat_code_t                                           ram_rd_code;
  logic                                                 ram_rd_en;
  fetch_state_t                                         fetch_q;
  fetch_state_t                                         fetch_next;

  // read check
  // verilator lint_off UNUSEDSIGNAL // the stage takes the corrected codes, not the data
  logic           [QWORDS_PER_BEAT-1:0][   QWORD_W-1:0] check_data;
  // verilator lint_on UNUSEDSIGNAL
  beat_code_t                                           check_fixed;
  logic           [QWORDS_PER_BEAT-1:0]                 check_single;
  logic           [QWORDS_PER_BEAT-1:0]                 check_double;

  // output stage
  beat_code_t                                           stage_head_q;
  beat_code_t                                           stage_tail_q;
  logic           [                1:0]                 stage_room;
  logic                                                 stage_push;
  logic                                                 stage_load_head;
  logic                                                 stage_load_tail;

  // offer
  ptr_t           [                1:0]                 window_base;
  txc_offer_t     [                1:0]                 window_offer;
  txc_offer_t                                           offer_q;
  txc_offer_t                                           offer_d;
  logic                                                 offer_mid_q;
  logic                                                 grant_ends_packet;
  ecc_event_t                                           ecc_event_q;
  ecc_event_t                                           ecc_event_next;

  // voter mismatches
  logic           [                2:0]                 input_mismatch;
  logic           [                2:0]                 pointer_mismatch;
  logic           [                2:0]                 last_mismatch;
  logic           [                2:0]                 bytes_mismatch;
  logic           [                2:0]                 fetch_mismatch;
  logic           [                2:0]                 event_mismatch;
  logic           [                2:0]                 offer_mismatch;
  logic           [                2:0]                 mid_mismatch;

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
  assign s_axis_tready = pointer_q.ready && !fsm_failed;
  assign in_accept = s_axis_tvalid && s_axis_tready;
  assign in_store = in_accept && !input_q.drop && !fsm_cut;
  assign in_packet_next = in_accept ? !s_axis_tlast : input_q.packet;

  always_comb begin
    input_next.packet     = in_packet_next;
    input_next.keep_error = in_store && !in_keep_ok;
    input_next.drop       = input_q.drop;
    if (fsm_cut) begin
      input_next.drop = in_packet_next;
    end else if (in_accept && s_axis_tlast) begin
      input_next.drop = 1'b0;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(input_state_t))
  ) u_input_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (input_next),
      .q       (input_q),
      .mismatch(input_mismatch)
  );

  assign br_reg_keep_error = input_q.keep_error;

  // pointers
  // The offer trails the write pointer by one cycle. A beat is then counted only after its RAM read
  // has been issued, so a granted beat is always in the output stage by the cycle it can be popped.
  assign write_ptr_next = pointer_q.write + ptr_t'(in_store);
  assign pop_ptr_next = pointer_q.pop + ptr_t'(pk_br_pop);
  assign fill_next = write_ptr_next - pointer_q.pop;

  // the grant selects the sum last, so the round robin of the other channels meets no adder
  assign grant_ptr_next = pointer_q.grant + ptr_t'(ta_br_grant_len);

  always_comb begin
    if (fsm_cut) begin
      pointer_next       = '0;
      pointer_next.ready = 1'b1;
    end else begin
      pointer_next.write = write_ptr_next;
      pointer_next.pop   = pop_ptr_next;
      // the pop only selects between two compares
      pointer_next.ready = pk_br_pop ? fill_next <= ptr_t'(DEPTH) : fill_next < ptr_t'(DEPTH);
      pointer_next.grant = ta_br_grant ? grant_ptr_next : pointer_q.grant;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(pointer_state_t))
  ) u_pointer_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (pointer_next),
      .q       (pointer_q),
      .mismatch(pointer_mismatch)
  );

  // per-beat side fields
  always_comb begin
    beat_last_next = beat_last_q;
    beat_bytes_next = beat_bytes_q;
    beat_last_next[pointer_q.write[ADDR_W-1:0]] = s_axis_tlast;
    beat_bytes_next[pointer_q.write[ADDR_W-1:0]] = in_high_byte;
  end

  ptd_tmr_reg #(
      .WIDTH(DEPTH)
  ) u_last_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (in_store),
      .d       (beat_last_next),
      .q       (beat_last_q),
      .mismatch(last_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(DEPTH * BYTE_CNT_W)
  ) u_bytes_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (in_store),
      .d       (beat_bytes_next),
      .q       (beat_bytes_q),
      .mismatch(bytes_mismatch)
  );

  // pin encoders
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_pin_enc
    ptd_secded_enc u_enc (
        .data(s_axis_tdata[q*QWORD_W+:QWORD_W]),
        .code(in_code[q])
    );
  end

  // two half-beat arrays, each under the flop threshold of the ram wrapper
  for (genvar h = 0; h < RAM_HALVES; h++) begin : g_half
    ptd_ram_2p #(
        .WORDS(DEPTH),
        .WIDTH(HALF_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (in_store),
        .wr_addr(pointer_q.write[ADDR_W-1:0]),
        .wr_data(in_code[h*HALF_QWORDS+:HALF_QWORDS]),
        .rd_en  (ram_rd_en),
        .rd_addr(fetch_q.fetch[ADDR_W-1:0]),
        .rd_data(ram_rd_code[h*HALF_QWORDS+:HALF_QWORDS])
    );
  end

  // read check
  // The stage loads the corrected codes, so a stored upset is counted here once and never reaches the
  // retry unit. The decoder sits between the array read and the stage, which is the only register on
  // the way to the packer.
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_check
    ptd_secded_fix u_fix (
        .code  (ram_rd_code[q]),
        .fixed (check_fixed[q]),
        .data  (check_data[q]),
        .single(check_single[q]),
        .double(check_double[q])
    );
  end

  // prefetch into the output stage
  // A read is issued only while the stage can take its data, counting the read in flight and
  // this cycle's pop, so two stage entries keep one beat per cycle flowing.
  assign stage_room = 2'd2 - fetch_q.stage_count - 2'(fetch_q.read_valid) + 2'(pk_br_pop);
  assign ram_rd_en  = (fetch_q.fetch != pointer_q.write) && (stage_room != 2'd0) && !fsm_cut;

  always_comb begin
    if (fsm_cut) begin
      fetch_next = '0;
    end else begin
      fetch_next.fetch       = fetch_q.fetch + ptr_t'(ram_rd_en);
      fetch_next.read_valid  = ram_rd_en;
      fetch_next.stage_count = fetch_q.stage_count + 2'(fetch_q.read_valid) - 2'(pk_br_pop);
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(fetch_state_t))
  ) u_fetch_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (fetch_next),
      .q       (fetch_q),
      .mismatch(fetch_mismatch)
  );

  assign stage_push = fetch_q.read_valid && !fsm_cut;
  assign stage_load_head = pk_br_pop ? (fetch_q.stage_count == 2'd2) || stage_push :
      (fetch_q.stage_count == 2'd0) && stage_push;
  assign stage_load_tail = stage_push &&
      ((fetch_q.stage_count == 2'd2) || (fetch_q.stage_count == 2'd1 && !pk_br_pop));

  always_ff @(posedge clk) begin
    if (stage_load_head) begin
      stage_head_q <= (fetch_q.stage_count == 2'd2) ? stage_tail_q : check_fixed;
    end
    if (stage_load_tail) begin
      stage_tail_q <= check_fixed;
    end
  end

  // a stream beat has no flag qword, and the code of a zero qword is zero
  assign br_pk_beat.data              = stage_head_q;
  assign br_pk_beat.flag              = '0;

  // ecc events
  assign ecc_event_next.corrected     = stage_push && (|check_single);
  assign ecc_event_next.uncorrectable = stage_push && (|check_double);

  ptd_tmr_reg #(
      .WIDTH($bits(ecc_event_t))
  ) u_event_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ecc_event_next),
      .q       (ecc_event_q),
      .mismatch(event_mismatch)
  );

  assign br_reg_corrected     = ecc_event_q.corrected;
  assign br_reg_uncorrectable = ecc_event_q.uncorrectable;
  assign br_fsm_loss          = ecc_event_q.uncorrectable;

  // offer, formed one cycle ahead into u_offer_reg
  // Without a grant the window starts at the grant pointer. A grant of every held beat moves it to
  // the first beat past the offer, which is known before the grant, and a shorter grant keeps the
  // end mark and only shortens the held count. The grant therefore only selects among three values
  // formed from flops. The write pointer stands for the visible one, so the offer still trails the
  // write pointer by one cycle.
  assign window_base[0]       = pointer_q.grant;
  assign window_base[1]       = pointer_q.grant + ptr_t'(offer_q.held);

  for (genvar w = 0; w < 2; w++) begin : g_window
    ptr_t                avail;
    logic [  WINDOW-1:0] last;
    logic                found;
    logic [WINDOW_W-1:0] pos;
    logic [  ADDR_W-1:0] eop_addr;

    assign avail = pointer_q.write - window_base[w];

    always_comb begin
      for (int i = 0; i < WINDOW; i++) begin
        last[i] = (ptr_t'(i) < avail) &&
            beat_last_q[ADDR_W'(window_base[w][ADDR_W-1:0] + ADDR_W'(i))];
      end
      found = |last;
      pos   = '0;
      for (int i = WINDOW - 1; i >= 0; i--) begin
        if (last[i]) begin
          pos = WINDOW_W'(i);
        end
      end
    end

    assign eop_addr = window_base[w][ADDR_W-1:0] + ADDR_W'(pos);

    always_comb begin
      window_offer[w] = '0;
      if (found) begin
        window_offer[w].held = SEG_LEN_W'(pos) + 1'b1;
      end else if (avail >= ptr_t'(WINDOW)) begin
        window_offer[w].held = SEG_LEN_W'(WINDOW);
      end else begin
        window_offer[w].held = SEG_LEN_W'(avail);
      end
      window_offer[w].eop_held   = found;
      window_offer[w].last_bytes = found ? beat_bytes_q[eop_addr] : '0;
    end
  end

  always_comb begin
    offer_d = window_offer[0];
    if (fsm_cut) begin
      offer_d = '0;
    end else if (ta_br_grant) begin
      if (ta_br_grant_len == offer_q.held) begin
        offer_d = window_offer[1];
      end else begin
        offer_d = offer_q;
        offer_d.held = offer_q.held - ta_br_grant_len;
      end
    end
    offer_d.sop = 1'b0;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(txc_offer_t))
  ) u_offer_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (offer_d),
      .q       (offer_q),
      .mismatch(offer_mismatch)
  );

  // packet position of the next grant
  assign grant_ends_packet = offer_q.eop_held && (ta_br_grant_len == offer_q.held);

  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_mid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (fsm_cut || ta_br_grant),
      .d       (!fsm_cut && !grant_ends_packet),
      .q       (offer_mid_q),
      .mismatch(mid_mismatch)
  );

  always_comb begin
    br_ta_offer     = offer_q;
    br_ta_offer.sop = !offer_mid_q;
  end

  assign br_reg_mismatch = |{input_mismatch, pointer_mismatch, last_mismatch, bytes_mismatch,
      fetch_mismatch, event_mismatch, offer_mismatch, mid_mismatch};

endmodule
