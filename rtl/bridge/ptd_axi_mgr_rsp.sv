module ptd_axi_mgr_rsp
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH
) (
    input  logic                                clk,
    input  ptd_pkg::rst_tree_t                  rst_n,
    // fabric responses
    input  logic                                push_valid,
    input  logic                                push_b,
    input  logic               [  AXI_ID_W-1:0] push_id,
    input  logic               [AXI_DATA_W-1:0] push_data,
    input  logic               [           1:0] push_resp,
    input  logic                                push_last,
    output logic                                room_next,
    // outgoing channel port
    output txc_offer_t                          br_ta_offer,
    output txc_beat_t                           br_pk_beat,
    input  logic                                ta_br_grant,
    input  logic               [ SEG_LEN_W-1:0] ta_br_grant_len,
    input  logic                                pk_br_pop,
    // control
    input  logic                                fsm_cut,
    output logic                                reg_corrected,
    output logic                                reg_uncorrectable,
    output logic                                reg_loss,
    output logic                                reg_mismatch
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned LOOK = MAX_SEG_BEATS + 1;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam logic [BYTE_CNT_W-1:0] FULL_BEAT = '1;
  localparam int unsigned RESP_W = 2;
  localparam int unsigned DATA_CODE_W = QWORDS_PER_BEAT * CODE_W;
  localparam int unsigned FLAG_USED_W = RESP_W + 1;
  localparam int unsigned FLAG_CODE_W = ECC_W + FLAG_USED_W;
  localparam int unsigned ENTRY_W = DATA_CODE_W + FLAG_CODE_W;
  localparam int unsigned RAM_HALVES = 2;
  localparam int unsigned LOW_HALF_W = 2 * CODE_W;
  localparam int unsigned WORDS = QWORDS_PER_BEAT + 1;

  typedef struct packed {
    logic                is_b;
    logic [AXI_ID_W-1:0] id;
    logic                flagged;
    logic                last;
    logic                chained;
  } meta_t;

  typedef struct packed {
    logic [IDX_W:0] wr;
    logic [IDX_W:0] commit;
    logic [IDX_W:0] rd;
  } queue_t;

  typedef struct packed {
    logic [IDX_W:0] fetch;
    logic           read_valid;
    logic [1:0]     stage_count;
  } fetch_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic loss;
    logic lost;
  } ecc_t;

  // code words of one entry, the flag qword shortened to its last and response bits
  typedef struct packed {
    logic [ECC_W-1:0]       flag_check;
    logic [FLAG_USED_W-1:0] flag;
    beat_code_t             data;
  } stage_t;

  meta_t [DEPTH-1:0] meta_q, meta_d;
  queue_t queue_q, queue_d;
  logic [IDS-1:0] open_q, open_d;
  txc_offer_t offer_q, offer_d;
  fetch_t fetch_q, fetch_d;
  ecc_t ecc_q, ecc_d;
  logic queue_en, open_en, meta_en;
  logic [2:0] queue_mismatch, open_mismatch, offer_mismatch, meta_mismatch, fetch_mismatch;
  logic [2:0] ecc_mismatch;
  logic [IDX_W:0] used_base;

  logic [1:0][IDX_W:0] window_base;
  txc_offer_t [1:0] window_offer;
  /* verilator lint_off UNUSEDSIGNAL */  // the chain mark is used only by run detection
  meta_t tail_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic push_chained;

  logic grant_take, pop_take, seg_eop;
  mm_hdr_t push_hdr;
  flag_qword_t push_flag, pop_flag;

  // protected storage and output stage
  logic [WORDS*QWORD_W-1:0] ram_wr_data;
  logic [ WORDS*CODE_W-1:0] ram_rd_code;
  /* verilator lint_off UNUSEDSIGNAL */  // the read goes on as codes, and the flag is shortened
  logic [WORDS*QWORD_W-1:0] ram_rd_data;
  logic [WORDS*CODE_W-1:0] ram_wr_code, ram_fixed_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] ram_wr_entry, ram_rd_entry;
  logic [WORDS-1:0] dec_single, dec_double;
  logic ram_rd_en, stage_push, stage_load_head, stage_load_tail;
  logic [1:0] stage_room;
  stage_t stage_head_q, stage_tail_q, stage_in;

  assign grant_take = ta_br_grant && !fsm_cut;
  assign pop_take = pk_br_pop && !fsm_cut;

  // offer, formed one cycle ahead into u_offer
  // Without a grant the window starts at the commit pointer. A grant of every held beat moves it
  // to the first beat past the offer, which is known before the grant, and a shorter grant only
  // shortens the held count. The grant therefore selects among three values formed from flops.
  // The write pointer stands for the visible one, so the offer still trails it by one cycle.
  assign window_base[0] = queue_q.commit;
  assign window_base[1] = queue_q.commit + (IDX_W + 1)'(offer_q.held);

  for (genvar w = 0; w < 2; w++) begin : g_window
    logic  [  IDX_W:0] avail;
    meta_t [DEPTH-1:0] ahead;
    logic [LOOK-1:0] avail_above, in_run;
    logic [MAX_SEG_BEATS-1:0] held_edge, run_stop, run_break;
    logic [SEG_LEN_W-1:0] held;
    logic run_end, open;

    assign avail = queue_q.wr - window_base[w];

    // Rotate the entries by the bits of the base rather than index them with base+j, so no adder
    // sits ahead of the lookup.
    always_comb begin
      meta_t [DEPTH-1:0] turned;
      ahead = meta_q;
      for (int b = 0; b < IDX_W; b++) begin
        for (int i = 0; i < DEPTH; i++) begin
          turned[i] = ahead[(i+(1<<b))%DEPTH];
        end
        if (window_base[w][b]) ahead = turned;
      end
    end

    // run detection over the uncommitted head
    always_comb begin
      logic start, chain;
      for (int j = 0; j < LOOK; j++) begin
        avail_above[j] = avail > (IDX_W + 1)'(j);
      end
      start = avail_above[0] && !ahead[0].is_b;
      chain = 1'b1;
      in_run[0] = start;
      for (int j = 1; j < LOOK; j++) begin
        chain = chain && ahead[j].chained;
        in_run[j] = start && avail_above[j] && chain;
      end
    end

    // Every beat of the run is held, the newest included. A run ends at RLAST or where the next
    // held beat belongs to another burst, and the held count is taken from the edge of the mask.
    always_comb begin
      for (int j = 0; j < MAX_SEG_BEATS; j++) begin
        run_stop[j]  = in_run[j] && ahead[j].last;
        run_break[j] = in_run[j] && avail_above[j+1] && !ahead[j+1].chained;
      end
      run_end = |{run_stop, run_break};
      held_edge = in_run[MAX_SEG_BEATS-1:0] & ~(in_run[MAX_SEG_BEATS:1]);
      held = in_run[MAX_SEG_BEATS-1] ? SEG_LEN_W'(MAX_SEG_BEATS) : '0;
      for (int j = 0; j < MAX_SEG_BEATS - 1; j++) begin
        held = held | ({SEG_LEN_W{held_edge[j]}} & SEG_LEN_W'(j + 1));
      end
    end

    // the packet of the id is still open, counting the whole grant of this cycle for the second
    always_comb begin
      open = open_q[ahead[0].id];
      if (w == 1 && offer_q.kind == KIND_READ && offer_q.id == ahead[0].id) begin
        open = !offer_q.eop_held;
      end
    end

    always_comb begin
      window_offer[w] = '0;
      window_offer[w].last_bytes = FULL_BEAT;
      window_offer[w].id = ahead[0].id;
      if (avail_above[0] && ahead[0].is_b) begin
        window_offer[w].held = SEG_LEN_W'(1);
        window_offer[w].eop_held = 1'b1;
        window_offer[w].sop = 1'b1;
        window_offer[w].kind = KIND_WRITE;
      end else if (avail_above[0]) begin
        window_offer[w].held = held;
        window_offer[w].eop_held = run_end;
        window_offer[w].sop = !open;
        window_offer[w].kind = KIND_READ;
        // a run broken before RLAST carries last=0 in an explicit flag
        for (int j = 0; j < MAX_SEG_BEATS; j++) begin
          window_offer[w].flag_mask[j] = in_run[j] && (ahead[j].flagged ||
              (run_break[j] && !ahead[j].last));
        end
      end
    end
  end

  // an uncorrectable word stops the offer until the cut
  always_comb begin
    offer_d = window_offer[0];
    if (fsm_cut || ecc_d.lost) begin
      offer_d = '0;
    end else if (ta_br_grant) begin
      if (ta_br_grant_len == offer_q.held) begin
        offer_d = window_offer[1];
      end else begin
        offer_d = offer_q;
        offer_d.held = offer_q.held - ta_br_grant_len;
        offer_d.flag_mask = offer_q.flag_mask >> ta_br_grant_len;
        offer_d.sop = 1'b0;
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(txc_offer_t))
  ) u_offer (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (offer_d),
      .q       (offer_q),
      .mismatch(offer_mismatch)
  );

  assign br_ta_offer = offer_q;
  assign seg_eop = offer_q.eop_held && ta_br_grant_len == offer_q.held;

  // the flag gets back its known bits
  always_comb begin
    pop_flag = '0;
    pop_flag.strb = '1;
    {pop_flag.last, pop_flag.resp} = stage_head_q.flag;
    br_pk_beat.data = stage_head_q.data;
    br_pk_beat.flag = {stage_head_q.flag_check, QWORD_W'(pop_flag)};
  end

  // room for a push in the next cycle, the pop only selects between two compares
  always_comb begin
    used_base = queue_q.wr - queue_q.rd;
    if (push_valid) used_base = used_base + 1'b1;
    room_next = pop_take ? used_base <= (IDX_W + 1)'(DEPTH) : used_base < (IDX_W + 1)'(DEPTH);
    if (fsm_cut) room_next = 1'b1;
  end

  // queue pointers and open packets
  always_comb begin
    queue_d = queue_q;
    open_d  = open_q;
    if (fsm_cut) begin
      queue_d = '0;
      open_d  = '0;
    end else begin
      if (push_valid) queue_d.wr = queue_q.wr + 1'b1;
      if (pop_take) queue_d.rd = queue_q.rd + 1'b1;
      if (grant_take) begin
        queue_d.commit = queue_q.commit + (IDX_W + 1)'(ta_br_grant_len);
      end
      if (grant_take && offer_q.kind == KIND_READ) begin
        open_d[offer_q.id] = !seg_eop;
      end
    end
  end

  assign queue_en = fsm_cut || push_valid || pop_take || grant_take;
  assign open_en  = fsm_cut || grant_take;

  ptd_tmr_reg #(
      .WIDTH($bits(queue_t))
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (queue_en),
      .d       (queue_d),
      .q       (queue_q),
      .mismatch(queue_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(IDS)
  ) u_open (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (open_en),
      .d       (open_d),
      .q       (open_q),
      .mismatch(open_mismatch)
  );

  // An R beat that continues the run of the entry before it is marked when it is written, which
  // keeps the id compares out of the offer path. The mark of the first entry after a cut is never
  // read, because its predecessor belongs to the old session.
  assign tail_meta = meta_q[queue_q.wr[IDX_W-1:0]-1'b1];
  assign push_chained = !push_b && !tail_meta.is_b && tail_meta.id == push_id && !tail_meta.last;

  always_comb begin
    meta_d = meta_q;
    meta_d[queue_q.wr[IDX_W-1:0]] = '{
        is_b: push_b,
        id: push_id,
        flagged: push_resp != RESP_OKAY,
        last: push_last,
        chained: push_chained
    };
  end

  assign meta_en = push_valid && !fsm_cut;

  ptd_tmr_reg #(
      .WIDTH($bits(meta_q))
  ) u_meta (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (meta_en),
      .d       (meta_d),
      .q       (meta_q),
      .mismatch(meta_mismatch)
  );

  // encode at the pins, a B as its header beat
  always_comb begin
    push_hdr = '0;
    push_hdr.id = push_id;
    push_hdr.resp = push_resp;
    push_flag = '0;
    push_flag.strb = '1;
    push_flag.resp = push_resp;
    push_flag.last = push_b || push_last;
  end

  assign ram_wr_data = {QWORD_W'(push_flag), push_b ? BEAT_W'(push_hdr) : push_data};

  for (genvar q = 0; q < WORDS; q++) begin : g_ecc
    ptd_secded_enc u_enc (
        .data(ram_wr_data[q*QWORD_W+:QWORD_W]),
        .code(ram_wr_code[q*CODE_W+:CODE_W])
    );

    ptd_secded_fix u_fix (
        .code  (ram_rd_code[q*CODE_W+:CODE_W]),
        .fixed (ram_fixed_code[q*CODE_W+:CODE_W]),
        .data  (ram_rd_data[q*QWORD_W+:QWORD_W]),
        .single(dec_single[q]),
        .double(dec_double[q])
    );
  end

  // The flag qword is stored shortened, as its check bits and its response and last bits. Its
  // strobes are all ones and its reserved bits zero, and both are restored before the decoder.
  assign ram_wr_entry = {
    ram_wr_code[DATA_CODE_W+QWORD_W+:ECC_W],
    ram_wr_code[DATA_CODE_W+AXI_STRB_W+:FLAG_USED_W],
    ram_wr_code[DATA_CODE_W-1:0]
  };
  assign ram_rd_code = {
    ram_rd_entry[ENTRY_W-1-:ECC_W],
    {(QWORD_W - AXI_STRB_W - FLAG_USED_W) {1'b0}},
    ram_rd_entry[DATA_CODE_W+:FLAG_USED_W],
    {AXI_STRB_W{1'b1}},
    ram_rd_entry[DATA_CODE_W-1:0]
  };

  // Two arrays, each small enough to stay in flops. Qwords 0 and 1 go in the lower one and the
  // rest in the upper one, so every array word starts with a whole code word.
  for (genvar h = 0; h < RAM_HALVES; h++) begin : g_half
    localparam int unsigned BASE = h == 0 ? 0 : LOW_HALF_W;
    localparam int unsigned WIDTH = h == 0 ? LOW_HALF_W : ENTRY_W - LOW_HALF_W;

    ptd_ram_2p #(
        .WORDS(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (meta_en),
        .wr_addr(queue_q.wr[IDX_W-1:0]),
        .wr_data(ram_wr_entry[BASE+:WIDTH]),
        .rd_en  (ram_rd_en),
        .rd_addr(fetch_q.fetch[IDX_W-1:0]),
        .rd_data(ram_rd_entry[BASE+:WIDTH])
    );
  end

  // prefetch into a two-entry output stage
  // The offer trails the write pointer by one cycle, so a beat is granted only after its read has
  // been issued and is in the stage by the first cycle in which it can be popped.
  assign stage_room = 2'd2 - fetch_q.stage_count - 2'(fetch_q.read_valid) + 2'(pop_take);
  assign ram_rd_en  = fetch_q.fetch != queue_q.wr && stage_room != 2'd0 && !fsm_cut;

  always_comb begin
    if (fsm_cut) begin
      fetch_d = '0;
    end else begin
      fetch_d.fetch = fetch_q.fetch + (IDX_W + 1)'(ram_rd_en);
      fetch_d.read_valid = ram_rd_en;
      fetch_d.stage_count = fetch_q.stage_count + 2'(fetch_q.read_valid) - 2'(pop_take);
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(fetch_t))
  ) u_fetch (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (fetch_d),
      .q       (fetch_q),
      .mismatch(fetch_mismatch)
  );

  assign stage_push = fetch_q.read_valid && !fsm_cut;
  assign stage_in = '{
          flag_check: ram_fixed_code[DATA_CODE_W+QWORD_W+:ECC_W],
          flag: ram_fixed_code[DATA_CODE_W+AXI_STRB_W+:FLAG_USED_W],
          data: ram_fixed_code[DATA_CODE_W-1:0]
      };
  assign stage_load_head = pop_take ? fetch_q.stage_count == 2'd2 || stage_push :
      fetch_q.stage_count == 2'd0 && stage_push;
  assign stage_load_tail = stage_push &&
      (fetch_q.stage_count == 2'd2 || (fetch_q.stage_count == 2'd1 && !pop_take));

  always_ff @(posedge clk) begin
    if (stage_load_head) stage_head_q <= fetch_q.stage_count == 2'd2 ? stage_tail_q : stage_in;
    if (stage_load_tail) stage_tail_q <= stage_in;
  end

  // ecc events, an uncorrectable word stops the offer until the cut
  always_comb begin
    ecc_d.corrected = stage_push && |dec_single;
    ecc_d.uncorrectable = stage_push && |dec_double;
    ecc_d.loss = stage_push && |dec_double && !ecc_q.lost;
    ecc_d.lost = !fsm_cut && (ecc_q.lost || (stage_push && |dec_double));
  end

  ptd_tmr_reg #(
      .WIDTH($bits(ecc_t))
  ) u_ecc (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ecc_d),
      .q       (ecc_q),
      .mismatch(ecc_mismatch)
  );

  assign reg_corrected = ecc_q.corrected;
  assign reg_uncorrectable = ecc_q.uncorrectable;
  assign reg_loss = ecc_q.loss;
  assign reg_mismatch = |{queue_mismatch, open_mismatch, offer_mismatch, meta_mismatch,
      fetch_mismatch, ecc_mismatch};

endmodule
