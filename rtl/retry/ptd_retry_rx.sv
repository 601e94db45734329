module ptd_retry_rx
  import ptd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned SEQ_W        = ptd_pkg::SEQ_W,
    parameter int unsigned REPLAY_SLOTS = ptd_pkg::REPLAY_SLOTS
    // verilator lint_on VARHIDDEN
) (
    input  logic                                 clk,
    input  ptd_pkg::rst_tree_t                   rst_n,
    // lane receiver
    input  logic               [     BEAT_W-1:0] lr_rr_beat,
    input  logic                                 lr_rr_valid,
    input  logic               [FLIT_BEAT_W-1:0] lr_rr_beat_idx,
    // unpacker
    output beat_code_t                           rr_up_payload,
    output logic                                 rr_up_valid,
    output logic               [FLIT_BEAT_W-1:0] rr_up_beat_idx,
    // retry transmitter
    output logic                                 rr_rt_ack_valid,
    output logic               [      SEQ_W-1:0] rr_rt_ack,
    output logic                                 rr_rt_nak,
    output logic               [      SEQ_W-1:0] rr_rt_tx_ack,
    output logic                                 rr_rt_tx_nak,
    input  logic                                 rt_rr_nak_sent,
    // arbiter credits
    output logic                                 rr_ta_credit_valid,
    output logic               [       VC_W-1:0] rr_ta_credit_vc,
    output logic               [   CREDIT_W-1:0] rr_ta_credit_count,
    // link state machine
    input  logic                                 fsm_rr_accept_en,
    input  logic                                 fsm_cut,
    output logic                                 rr_fsm_good_flit,
    output logic                                 rr_fsm_crc_error,
    // registers
    input  logic               [    TIMER_W-1:0] reg_rr_nak_timeout,
    output logic                                 rr_reg_crc_error,
    output logic                                 rr_reg_nak_sent,
    output logic                                 rr_reg_flit_received,
    output logic                                 rr_reg_mismatch
);

  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int unsigned TAIL_W = BEAT_W - HDR_W - CRC_W;
  localparam int unsigned TAIL_QWORDS = TAIL_W / QWORD_W;
  localparam logic [FLIT_BEAT_W-1:0] LAST_BEAT = FLIT_BEAT_W'(BEATS_PER_FLIT - 1);
  localparam logic [SEQ_W-1:0] WINDOW = SEQ_W'(REPLAY_SLOTS);

  // flit_hdr_t, with the sequence fields at this unit's width
  typedef struct packed {
    logic [HDR_W-2*SEQ_W-CREDIT_W-VC_W-4:0] reserved;
    logic [CREDIT_W-1:0]                    credit_count;
    logic [VC_W-1:0]                        credit_vc;
    logic [SEQ_W-1:0]                       ack;
    logic [SEQ_W-1:0]                       seq;
    logic                                   nak;
    flit_type_e                             ftype;
  } wire_hdr_t;

  typedef struct packed {
    logic [SEQ_W-1:0] last_seq;
    logic             pending;
  } rx_state_t;

  localparam rx_state_t RX_STATE_RESET = '{last_seq: '1, pending: 1'b0};

  typedef struct packed {
    logic                   active;
    logic [FLIT_BEAT_W-1:0] next;
    logic                   sel;
  } assembly_t;

  typedef struct packed {
    logic      done;
    logic      crc_ok;
    logic      sel;
    wire_hdr_t hdr;
  } check_t;

  typedef struct packed {
    logic               req;
    logic [TIMER_W-1:0] timer;
  } nak_t;

  typedef struct packed {
    logic                   active;
    logic [FLIT_BEAT_W-1:0] next;
    logic                   sel;
    logic                   up_valid;
    logic [FLIT_BEAT_W-1:0] up_idx;
  } delivery_t;

  typedef struct packed {
    logic                ack_valid;
    logic                header_valid;
    logic [SEQ_W-1:0]    ack;
    logic                nak;
    logic [VC_W-1:0]     credit_vc;
    logic [CREDIT_W-1:0] credit_count;
    logic                crc_error;
  } header_t;

  localparam header_t HEADER_RESET = '{
      ack_valid: 1'b0,
      header_valid: 1'b0,
      ack: '1,
      nak: 1'b0,
      credit_vc: '0,
      credit_count: '0,
      crc_error: 1'b0
  };

  rx_state_t st_q;
  rx_state_t st_d;
  logic [2:0] st_mismatch;

  // flit assembly
  assembly_t asm_q;
  assembly_t asm_d;
  logic asm_en;
  logic [2:0] asm_mismatch;
  beat_code_t beat_code;
  beat_code_t [1:0][BEATS_PER_FLIT-2:0] store_q;
  qword_code_t [1:0][TAIL_QWORDS-1:0] store_tail_q;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_in;
  logic [CRC_W-1:0] crc_beat;
  logic [CRC_W-1:0] crc_last;
  logic beat_start;
  logic beat_in_order;
  logic beat_take;
  logic frame_error;

  // flit check result
  // verilator lint_off UNUSEDSIGNAL
  check_t chk_q;  // reserved header bits are ignored
  // verilator lint_on UNUSEDSIGNAL
  check_t chk_d;
  logic [2:0] chk_mismatch;

  // decision
  logic good;
  logic is_data;
  logic is_idle;
  logic [SEQ_W-1:0] expected;
  logic [SEQ_W-1:0] newer_offset;
  logic in_order;
  logic older;
  logic deliver;
  logic want_nak;
  logic clear_nak;

  nak_t nak_q;
  nak_t nak_d;
  logic [2:0] nak_mismatch;
  logic nak_timeout;

  // delivery
  delivery_t dl_q;
  delivery_t dl_d;
  logic [2:0] dl_mismatch;
  beat_code_t up_payload_q;
  logic up_load;
  logic up_sel;
  logic [FLIT_BEAT_W-1:0] up_idx;
  beat_code_t up_payload;

  // events
  header_t hd_q;
  header_t hd_d;
  logic [2:0] hd_mismatch;
  logic nak_sent_q;

  // sequence state, triplicated
  ptd_tmr_reg #(
      .WIDTH($bits(rx_state_t)),
      .RESET(RX_STATE_RESET)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (st_d),
      .q       (st_q),
      .mismatch(st_mismatch)
  );

  // beats of a flit arrive in order, possibly with gaps
  assign beat_start    = (lr_rr_beat_idx == '0);
  assign beat_in_order = beat_start || (asm_q.active && (lr_rr_beat_idx == asm_q.next));
  assign beat_take     = lr_rr_valid && beat_in_order && !fsm_cut;
  assign frame_error   = lr_rr_valid && !beat_in_order && asm_q.active && !fsm_cut;
  assign crc_in        = beat_start ? CRC_INIT : crc_q;

  ptd_crc32 #(
      .DATA_W(BEAT_W)
  ) u_crc_beat (
      .crc_in (crc_in),
      .data   (lr_rr_beat),
      .crc_out(crc_beat)
  );

  ptd_crc32 #(
      .DATA_W(TAIL_W + HDR_W)
  ) u_crc_last (
      .crc_in (crc_q),
      .data   (lr_rr_beat[TAIL_W+HDR_W-1:0]),
      .crc_out(crc_last)
  );

  // payload encoded beside the crc step
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_encode
    ptd_secded_enc u_enc (
        .data(lr_rr_beat[q*QWORD_W+:QWORD_W]),
        .code(beat_code[q])
    );
  end

  // assembly position
  always_comb begin
    asm_d = asm_q;
    if (fsm_cut || frame_error) begin
      asm_d.active = 1'b0;
    end else if (beat_take) begin
      asm_d.active = (lr_rr_beat_idx != LAST_BEAT);
      asm_d.next   = lr_rr_beat_idx + 1'b1;
      if (lr_rr_beat_idx == LAST_BEAT) begin
        asm_d.sel = !asm_q.sel;
      end
    end
  end

  assign asm_en = fsm_cut || frame_error || beat_take;

  ptd_tmr_reg #(
      .WIDTH($bits(assembly_t))
  ) u_assembly (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (asm_en),
      .d       (asm_d),
      .q       (asm_q),
      .mismatch(asm_mismatch)
  );

  // flit under check
  always_comb begin
    chk_d      = chk_q;
    chk_d.done = 1'b0;
    if (beat_take && (lr_rr_beat_idx == LAST_BEAT)) begin
      chk_d.done   = 1'b1;
      chk_d.crc_ok = (~crc_last == lr_rr_beat[BEAT_W-1-:CRC_W]);
      chk_d.hdr    = lr_rr_beat[TAIL_W+:HDR_W];
      chk_d.sel    = asm_q.sel;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(check_t))
  ) u_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (chk_d),
      .q       (chk_q),
      .mismatch(chk_mismatch)
  );

  // running crc, an upset fails the flit's check and is replayed
  // It has no reset, because a flit's first beat starts from CRC_INIT and only an in-order beat reads it.
  always_ff @(posedge clk) begin
    if (beat_take) begin
      crc_q <= crc_beat;
    end
  end

  // flit store of code words, two flits
  always_ff @(posedge clk) begin
    if (beat_take) begin
      for (int b = 0; b < BEATS_PER_FLIT - 1; b++) begin
        if (lr_rr_beat_idx == FLIT_BEAT_W'(b)) begin
          store_q[asm_q.sel][b] <= beat_code;
        end
      end
      if (lr_rr_beat_idx == LAST_BEAT) begin
        store_tail_q[asm_q.sel] <= beat_code[TAIL_QWORDS-1:0];
      end
    end
  end

  // flit decision
  assign is_data = (chk_q.hdr.ftype == FLIT_DATA);
  assign is_idle = (chk_q.hdr.ftype == FLIT_IDLE);
  assign good = chk_q.done && chk_q.crc_ok && (is_data || is_idle);
  assign expected = st_q.last_seq + 1'b1;
  assign newer_offset = chk_q.hdr.seq - st_q.last_seq;
  assign in_order = (chk_q.hdr.seq == expected);
  assign older = ((st_q.last_seq - chk_q.hdr.seq) < WINDOW);
  assign deliver = good && is_data && in_order && fsm_rr_accept_en;
  assign clear_nak = deliver || (good && is_idle && (chk_q.hdr.seq == st_q.last_seq));
  // no nak while the link is down, so a flit ended by a cut leaves nothing pending for the next session
  assign want_nak = fsm_rr_accept_en && (frame_error || (chk_q.done && !good) ||
      (good && is_data && !in_order && !older) ||
      (good && is_idle && (newer_offset != '0) && (newer_offset <= WINDOW)));

  // nak request and timeout
  assign nak_timeout = st_q.pending && !nak_q.req && (reg_rr_nak_timeout != '0) &&
      (nak_q.timer >= reg_rr_nak_timeout);

  always_comb begin
    st_d      = st_q;
    nak_d.req = nak_q.req;
    if (rt_rr_nak_sent) begin
      nak_d.req = 1'b0;
    end
    if (nak_timeout) begin
      nak_d.req = 1'b1;
    end
    if (deliver) begin
      st_d.last_seq = chk_q.hdr.seq;
    end
    if (clear_nak) begin
      st_d.pending = 1'b0;
      nak_d.req    = 1'b0;
    end else if (want_nak && !st_q.pending) begin
      st_d.pending = 1'b1;
      nak_d.req    = 1'b1;
    end
    if (fsm_cut) begin
      st_d      = RX_STATE_RESET;
      nak_d.req = 1'b0;
    end
  end

  always_comb begin
    nak_d.timer = nak_q.timer;
    if (fsm_cut || !st_q.pending || nak_q.req || nak_timeout) begin
      nak_d.timer = '0;
    end else if (nak_q.timer != '1) begin
      nak_d.timer = nak_q.timer + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(nak_t))
  ) u_nak (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (nak_d),
      .q       (nak_q),
      .mismatch(nak_mismatch)
  );

  // payload delivery, four beats back to back
  assign up_load = deliver || dl_q.active;
  assign up_sel  = dl_q.active ? dl_q.sel : chk_q.sel;
  assign up_idx  = dl_q.active ? dl_q.next : '0;

  always_comb begin
    up_payload = '0;
    case (up_idx)
      2'd0: up_payload = store_q[up_sel][0];
      2'd1: up_payload = store_q[up_sel][1];
      2'd2: up_payload = store_q[up_sel][2];
      default: up_payload[TAIL_QWORDS-1:0] = store_tail_q[up_sel];
    endcase
  end

  always_comb begin
    dl_d = dl_q;
    if (fsm_cut) begin
      dl_d.active   = 1'b0;
      dl_d.up_valid = 1'b0;
    end else begin
      dl_d.up_valid = up_load;
      if (up_load) begin
        dl_d.up_idx = up_idx;
        dl_d.sel    = up_sel;
        dl_d.next   = up_idx + 1'b1;
        dl_d.active = (up_idx != LAST_BEAT);
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(delivery_t))
  ) u_delivery (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (dl_d),
      .q       (dl_q),
      .mismatch(dl_mismatch)
  );

  always_ff @(posedge clk) begin
    if (up_load) begin
      up_payload_q <= up_payload;
    end
  end

  assign rr_up_valid    = dl_q.up_valid;
  assign rr_up_beat_idx = dl_q.up_idx;
  assign rr_up_payload  = up_payload_q;

  // events
  always_comb begin
    hd_d              = hd_q;
    hd_d.ack_valid    = good && !fsm_cut;

    // a good flit that leaves the pipeline after a cut still carries the old session's counts
    hd_d.header_valid = good && !fsm_cut && fsm_rr_accept_en;
    hd_d.crc_error    = (chk_q.done && !good) || frame_error;
    if (good) begin
      hd_d.ack          = chk_q.hdr.ack;
      hd_d.nak          = chk_q.hdr.nak;
      hd_d.credit_vc    = chk_q.hdr.credit_vc;
      hd_d.credit_count = chk_q.hdr.credit_count;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(header_t)),
      .RESET(HEADER_RESET)
  ) u_header (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (hd_d),
      .q       (hd_q),
      .mismatch(hd_mismatch)
  );

  // counter event only
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      nak_sent_q <= 1'b0;
    end else begin
      nak_sent_q <= rt_rr_nak_sent && nak_q.req;
    end
  end

  assign rr_rt_ack_valid = hd_q.header_valid;
  assign rr_rt_ack = hd_q.ack;
  assign rr_rt_nak = hd_q.nak;
  assign rr_rt_tx_ack = st_q.last_seq;
  assign rr_rt_tx_nak = nak_q.req;
  assign rr_ta_credit_valid = hd_q.header_valid;
  assign rr_ta_credit_vc = hd_q.credit_vc;
  assign rr_ta_credit_count = hd_q.credit_count;
  assign rr_fsm_good_flit = hd_q.ack_valid;
  assign rr_fsm_crc_error = hd_q.crc_error;
  assign rr_reg_crc_error = hd_q.crc_error;
  assign rr_reg_nak_sent = nak_sent_q;
  assign rr_reg_flit_received = hd_q.ack_valid;

  assign rr_reg_mismatch = (|st_mismatch) || (|asm_mismatch) || (|chk_mismatch) ||
      (|nak_mismatch) || (|dl_mismatch) || (|hd_mismatch);

endmodule
