module ptd_replay_buffer
  import ptd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // new flit write
    input  logic                    wr_en,
    input  logic [      SLOT_W-1:0] wr_slot,
    input  logic [ FLIT_BEAT_W-1:0] wr_beat,
    input  logic [      BEAT_W-1:0] wr_data,
    // replay read
    input  logic                    rd_en,
    input  logic [      SLOT_W-1:0] rd_slot,
    input  logic [ FLIT_BEAT_W-1:0] rd_beat,
    input  logic                    rd_flush,
    output logic                    rd_valid,
    output logic [      BEAT_W-1:0] rd_data,
    output logic                    rd_single,
    output logic                    rd_double,
    input  logic                    rd_pop,
    // scrubber
    input  logic                    scrub_en,
    input  logic                    cut,
    input  logic [      SLOT_W-1:0] oldest_slot,
    input  logic [        SLOT_W:0] outstanding,
    output logic [REPLAY_SLOTS-1:0] poison,
    output logic                    scrub_idle_request,
    output logic                    fill_done,
    output logic                    scrub_correct,
    output logic                    scrub_uncorrectable
);

  localparam int unsigned BANK_W = $clog2(REPLAY_BANKS);
  localparam int unsigned ENTRY_W = BEAT_W + 2;
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              single;
    logic              double_err;
  } read_entry_t;

  logic        [     REPLAY_BANKS-1:0]                   wr_use;
  logic        [     REPLAY_BANKS-1:0]                   rd_use;
  logic        [     REPLAY_BANKS-1:0]                   bank_free;
  logic        [     REPLAY_ROW_W-1:0]                   wr_row;
  logic        [     REPLAY_ROW_W-1:0]                   rd_row;
  logic        [     REPLAY_BANKS-1:0][     QWORD_W-1:0] dec_data;
  logic        [     REPLAY_BANKS-1:0]                   dec_single;
  logic        [     REPLAY_BANKS-1:0]                   dec_double;
  logic        [     REPLAY_BANKS-1:0]                   scrub_use;
  logic        [     REPLAY_BANKS-1:0]                   scrub_we;
  logic        [     REPLAY_BANKS-1:0][REPLAY_ROW_W-1:0] scrub_row;
  logic        [     REPLAY_BANKS-1:0][     QWORD_W-1:0] scrub_data;

  logic                                                  rd_inflight_q;
  logic        [           BANK_W-1:0]                   rd_rotate_q;
  logic                                                  rd_last_q;
  read_entry_t                                           read_entry;
  read_entry_t                                           head;
  logic                                                  queue_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic                                                  queue_full;  // read by the bound checker
  logic        [$clog2(QUEUE_DEPTH):0]                   queue_count;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  assign wr_row = {wr_slot, wr_beat};
  assign rd_row = {rd_slot, rd_beat};

  // banks: qword k of slot s sits in bank (k + s) mod 4, row 4s + k/4
  for (genvar b = 0; b < REPLAY_BANKS; b++) begin : g_bank
    logic [      BANK_W-1:0] wr_qword;
    logic [      BANK_W-1:0] rd_qword;
    logic                    ram_en;
    logic                    ram_we;
    logic [REPLAY_ROW_W-1:0] ram_addr;
    logic [     QWORD_W-1:0] enc_in;
    logic [      CODE_W-1:0] ram_wdata;
    logic [      CODE_W-1:0] ram_rdata;

    assign wr_qword = BANK_W'(b) - wr_slot[BANK_W-1:0];
    assign rd_qword = BANK_W'(b) - rd_slot[BANK_W-1:0];

    // beat 3 holds three qwords, so one bank stays free
    assign wr_use[b] = wr_en && !((wr_beat == 2'd3) && (wr_qword == 2'd3));
    assign rd_use[b] = rd_en && !((rd_beat == 2'd3) && (rd_qword == 2'd3));
    assign bank_free[b] = !wr_use[b] && !rd_use[b];

    // port arbitration: write, replay read, scrubber
    assign ram_en = wr_use[b] || rd_use[b] || scrub_use[b];
    assign ram_we = wr_use[b] || (!rd_use[b] && scrub_we[b]);
    assign ram_addr = wr_use[b] ? wr_row : rd_use[b] ? rd_row : scrub_row[b];
    assign enc_in = wr_use[b] ? wr_data[wr_qword*QWORD_W+:QWORD_W] : scrub_data[b];

    ptd_secded_enc u_enc (
        .data(enc_in),
        .code(ram_wdata)
    );

    ptd_ram_1p #(
        .WORDS(REPLAY_ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    ptd_secded_dec u_dec (
        .code  (ram_rdata),
        .data  (dec_data[b]),
        .single(dec_single[b]),
        .double(dec_double[b])
    );
  end

  ptd_scrubber u_scrubber (
      .clk          (clk),
      .rst_n        (rst_n),
      .scrub_en     (scrub_en),
      .cut          (cut),
      .bank_free    (bank_free),
      .bank_write   (wr_use),
      .write_row    (wr_row),
      .read_data    (dec_data),
      .read_single  (dec_single),
      .read_double  (dec_double),
      .oldest_slot  (oldest_slot),
      .outstanding  (outstanding),
      .scrub_use    (scrub_use),
      .scrub_we     (scrub_we),
      .scrub_row    (scrub_row),
      .scrub_data   (scrub_data),
      .poison       (poison),
      .idle_request (scrub_idle_request),
      .fill_done    (fill_done),
      .correct      (scrub_correct),
      .uncorrectable(scrub_uncorrectable)
  );

  // replay read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_inflight_q <= 1'b0;
      rd_rotate_q   <= '0;
      rd_last_q     <= 1'b0;
    end else begin
      rd_inflight_q <= rd_en && !rd_flush;
      if (rd_en) begin
        rd_rotate_q <= rd_slot[BANK_W-1:0];
        rd_last_q   <= (rd_beat == 2'd3);
      end
    end
  end

  // beat assembly after decode
  always_comb begin
    read_entry = '0;
    for (int q = 0; q < REPLAY_BANKS; q++) begin
      logic [BANK_W-1:0] bank;
      bank = BANK_W'(q) + rd_rotate_q;
      if (!(rd_last_q && (q == REPLAY_BANKS - 1))) begin
        read_entry.data[q*QWORD_W+:QWORD_W] = dec_data[bank];
        read_entry.single |= dec_single[bank];
        read_entry.double_err |= dec_double[bank];
      end
    end
  end

  // decoded beats wait here across a stall of the lane
  ptd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (rd_flush),
      .push     (rd_inflight_q && !rd_flush),
      .push_data(read_entry),
      .full     (queue_full),
      .pop      (rd_pop),
      .pop_data (head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign rd_valid  = !queue_empty;
  assign rd_data   = head.data;
  assign rd_single = head.single;
  assign rd_double = head.double_err;

endmodule
