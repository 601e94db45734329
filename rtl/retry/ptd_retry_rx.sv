module ptd_retry_rx
  import ptd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // lane receiver
    input  logic [     BEAT_W-1:0] lr_rr_beat,
    input  logic                   lr_rr_valid,
    input  logic [FLIT_BEAT_W-1:0] lr_rr_beat_idx,
    // unpacker
    output logic [     BEAT_W-1:0] rr_up_payload,
    output logic                   rr_up_valid,
    output logic [FLIT_BEAT_W-1:0] rr_up_beat_idx,
    // retry transmitter
    output logic                   rr_rt_ack_valid,
    output logic [      SEQ_W-1:0] rr_rt_ack,
    output logic                   rr_rt_nak,
    output logic [      SEQ_W-1:0] rr_rt_tx_ack,
    output logic                   rr_rt_tx_nak,
    input  logic                   rt_rr_nak_sent,
    // arbiter credits
    output logic                   rr_ta_credit_valid,
    output logic [       VC_W-1:0] rr_ta_credit_vc,
    output logic [   CREDIT_W-1:0] rr_ta_credit_count,
    // link state machine
    input  logic                   fsm_rr_accept_en,
    input  logic                   fsm_cut,
    output logic                   rr_fsm_good_flit,
    output logic                   rr_fsm_crc_error,
    // registers
    input  logic [    TIMER_W-1:0] reg_rr_nak_timeout,
    output logic                   rr_reg_crc_error,
    output logic                   rr_reg_nak_sent,
    output logic                   rr_reg_flit_received,
    output logic                   rr_reg_mismatch
);

  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int unsigned TAIL_W = BEAT_W - HDR_W - CRC_W;
  localparam logic [FLIT_BEAT_W-1:0] LAST_BEAT = FLIT_BEAT_W'(BEATS_PER_FLIT - 1);
  localparam logic [SEQ_W-1:0] WINDOW = SEQ_W'(REPLAY_SLOTS);

  typedef struct packed {
    logic [SEQ_W-1:0] last_seq;
    logic             pending;
  } rx_state_t;

  localparam rx_state_t RX_STATE_RESET = '{last_seq: '1, pending: 1'b0};

  rx_state_t st_q;
  rx_state_t st_d;
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] st_mismatch;
  // verilator lint_on UNUSEDSIGNAL

  // flit assembly
  logic [1:0][BEATS_PER_FLIT-2:0][BEAT_W-1:0] store_q;
  logic [1:0][TAIL_W-1:0] store_tail_q;
  logic asm_active_q;
  logic [FLIT_BEAT_W-1:0] asm_next_q;
  logic asm_sel_q;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_in;
  logic [CRC_W-1:0] crc_beat;
  logic [CRC_W-1:0] crc_last;
  logic beat_start;
  logic beat_in_order;
  logic beat_take;
  logic frame_error;

  // flit check result
  logic done_q;
  logic done_crc_ok_q;
  logic done_sel_q;
  // verilator lint_off UNUSEDSIGNAL
  flit_hdr_t done_hdr_q;  // reserved bits are ignored
  // verilator lint_on UNUSEDSIGNAL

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

  logic nak_req_q;
  logic nak_req_d;
  logic [TIMER_W-1:0] nak_timer_q;
  logic nak_timeout;

  // delivery
  logic dl_active_q;
  logic [FLIT_BEAT_W-1:0] dl_next_q;
  logic dl_sel_q;
  logic up_valid_q;
  logic [FLIT_BEAT_W-1:0] up_idx_q;
  logic [BEAT_W-1:0] up_payload_q;
  logic up_load;
  logic up_sel;
  logic [FLIT_BEAT_W-1:0] up_idx;
  logic [BEAT_W-1:0] up_payload;

  // events
  logic ack_valid_q;
  logic header_valid_q;
  logic [SEQ_W-1:0] ack_q;
  logic nak_q;
  logic [VC_W-1:0] credit_vc_q;
  logic [CREDIT_W-1:0] credit_count_q;
  logic crc_error_q;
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
  assign beat_in_order = beat_start || (asm_active_q && (lr_rr_beat_idx == asm_next_q));
  assign beat_take     = lr_rr_valid && beat_in_order && !fsm_cut;
  assign frame_error   = lr_rr_valid && !beat_in_order && asm_active_q && !fsm_cut;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_active_q  <= 1'b0;
      asm_next_q    <= '0;
      asm_sel_q     <= 1'b0;
      crc_q         <= '0;
      done_q        <= 1'b0;
      done_crc_ok_q <= 1'b0;
      done_sel_q    <= 1'b0;
      done_hdr_q    <= '0;
    end else begin
      done_q <= 1'b0;
      if (fsm_cut || frame_error) begin
        asm_active_q <= 1'b0;
      end else if (beat_take) begin
        asm_active_q <= (lr_rr_beat_idx != LAST_BEAT);
        asm_next_q   <= lr_rr_beat_idx + 1'b1;
        crc_q        <= crc_beat;
        if (lr_rr_beat_idx == LAST_BEAT) begin
          done_q        <= 1'b1;
          done_crc_ok_q <= (~crc_last == lr_rr_beat[BEAT_W-1-:CRC_W]);
          done_hdr_q    <= lr_rr_beat[TAIL_W+:HDR_W];
          done_sel_q    <= asm_sel_q;
          asm_sel_q     <= !asm_sel_q;
        end
      end
    end
  end

  // flit store, two flits
  always_ff @(posedge clk) begin
    if (beat_take) begin
      for (int b = 0; b < BEATS_PER_FLIT - 1; b++) begin
        if (lr_rr_beat_idx == FLIT_BEAT_W'(b)) begin
          store_q[asm_sel_q][b] <= lr_rr_beat;
        end
      end
      if (lr_rr_beat_idx == LAST_BEAT) begin
        store_tail_q[asm_sel_q] <= lr_rr_beat[TAIL_W-1:0];
      end
    end
  end

  // flit decision
  assign is_data = (done_hdr_q.ftype == FLIT_DATA);
  assign is_idle = (done_hdr_q.ftype == FLIT_IDLE);
  assign good = done_q && done_crc_ok_q && (is_data || is_idle);
  assign expected = st_q.last_seq + 1'b1;
  assign newer_offset = done_hdr_q.seq - st_q.last_seq;
  assign in_order = (done_hdr_q.seq == expected);
  assign older = ((st_q.last_seq - done_hdr_q.seq) < WINDOW);
  assign deliver = good && is_data && in_order && fsm_rr_accept_en;
  assign clear_nak = deliver || (good && is_idle && (done_hdr_q.seq == st_q.last_seq));
  assign want_nak     = frame_error || (done_q && !good) ||
      (good && is_data && !in_order && !older) ||
      (good && is_idle && (newer_offset != '0) && (newer_offset <= WINDOW));

  // nak request and timeout
  assign nak_timeout = st_q.pending && !nak_req_q && (reg_rr_nak_timeout != '0) &&
      (nak_timer_q >= reg_rr_nak_timeout);

  always_comb begin
    st_d      = st_q;
    nak_req_d = nak_req_q;
    if (rt_rr_nak_sent) begin
      nak_req_d = 1'b0;
    end
    if (nak_timeout) begin
      nak_req_d = 1'b1;
    end
    if (deliver) begin
      st_d.last_seq = done_hdr_q.seq;
    end
    if (clear_nak) begin
      st_d.pending = 1'b0;
      nak_req_d    = 1'b0;
    end else if (want_nak && !st_q.pending) begin
      st_d.pending = 1'b1;
      nak_req_d    = 1'b1;
    end
    if (fsm_cut) begin
      st_d      = RX_STATE_RESET;
      nak_req_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_req_q   <= 1'b0;
      nak_timer_q <= '0;
    end else begin
      nak_req_q <= nak_req_d;
      if (fsm_cut || !st_q.pending || nak_req_q || nak_timeout) begin
        nak_timer_q <= '0;
      end else if (nak_timer_q != '1) begin
        nak_timer_q <= nak_timer_q + 1'b1;
      end
    end
  end

  // payload delivery, four beats back to back
  assign up_load = deliver || dl_active_q;
  assign up_sel  = dl_active_q ? dl_sel_q : done_sel_q;
  assign up_idx  = dl_active_q ? dl_next_q : '0;

  always_comb begin
    up_payload = '0;
    case (up_idx)
      2'd0: up_payload = store_q[up_sel][0];
      2'd1: up_payload = store_q[up_sel][1];
      2'd2: up_payload = store_q[up_sel][2];
      default: up_payload[TAIL_W-1:0] = store_tail_q[up_sel];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_active_q <= 1'b0;
      dl_next_q   <= '0;
      dl_sel_q    <= 1'b0;
      up_valid_q  <= 1'b0;
      up_idx_q    <= '0;
    end else if (fsm_cut) begin
      dl_active_q <= 1'b0;
      up_valid_q  <= 1'b0;
    end else begin
      up_valid_q <= up_load;
      if (up_load) begin
        up_idx_q    <= up_idx;
        dl_sel_q    <= up_sel;
        dl_next_q   <= up_idx + 1'b1;
        dl_active_q <= (up_idx != LAST_BEAT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (up_load) begin
      up_payload_q <= up_payload;
    end
  end

  assign rr_up_valid    = up_valid_q;
  assign rr_up_beat_idx = up_idx_q;
  assign rr_up_payload  = up_payload_q;

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q    <= 1'b0;
      header_valid_q <= 1'b0;
      ack_q          <= '1;
      nak_q          <= 1'b0;
      credit_vc_q    <= '0;
      credit_count_q <= '0;
      crc_error_q    <= 1'b0;
      nak_sent_q     <= 1'b0;
    end else begin
      ack_valid_q <= good && !fsm_cut;

      // a good flit that leaves the pipeline after a cut still carries the old session's counts
      header_valid_q <= good && !fsm_cut && fsm_rr_accept_en;
      crc_error_q <= (done_q && !good) || frame_error;
      nak_sent_q <= rt_rr_nak_sent && nak_req_q;
      if (good) begin
        ack_q          <= done_hdr_q.ack;
        nak_q          <= done_hdr_q.nak;
        credit_vc_q    <= done_hdr_q.credit_vc;
        credit_count_q <= done_hdr_q.credit_count;
      end
    end
  end

  assign rr_rt_ack_valid      = header_valid_q;
  assign rr_rt_ack            = ack_q;
  assign rr_rt_nak            = nak_q;
  assign rr_rt_tx_ack         = st_q.last_seq;
  assign rr_rt_tx_nak         = nak_req_q;
  assign rr_ta_credit_valid   = header_valid_q;
  assign rr_ta_credit_vc      = credit_vc_q;
  assign rr_ta_credit_count   = credit_count_q;
  assign rr_fsm_good_flit     = ack_valid_q;
  assign rr_fsm_crc_error     = crc_error_q;
  assign rr_reg_crc_error     = crc_error_q;
  assign rr_reg_nak_sent      = nak_sent_q;
  assign rr_reg_flit_received = ack_valid_q;

  assign rr_reg_mismatch      = |st_mismatch;

endmodule
