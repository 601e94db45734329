module ptd_replay_buffer
  import ptd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned REPLAY_SLOTS = ptd_pkg::REPLAY_SLOTS,
    localparam int unsigned SLOT_W = $clog2(REPLAY_SLOTS),
    localparam int unsigned REPLAY_ROWS = REPLAY_SLOTS * BEATS_PER_FLIT,
    localparam int unsigned REPLAY_ROW_W = $clog2(REPLAY_ROWS)
    // verilator lint_on VARHIDDEN
) (
    input  logic                                  clk,
    input  ptd_pkg::rst_tree_t                    rst_n,
    // new flit write
    input  logic                                  wr_en,
    input  logic               [      SLOT_W-1:0] wr_slot,
    input  logic               [ FLIT_BEAT_W-1:0] wr_beat,
    input  beat_code_t                            wr_data,
    // replay read
    input  logic                                  rd_en,
    input  logic               [      SLOT_W-1:0] rd_slot,
    input  logic               [ FLIT_BEAT_W-1:0] rd_beat,
    input  logic                                  rd_flush,
    output logic                                  rd_valid,
    output beat_code_t                            rd_data,
    input  logic                                  rd_pop,
    // scrubber
    input  logic                                  scrub_en,
    input  logic                                  cut,
    input  logic               [      SLOT_W-1:0] oldest_slot,
    input  logic               [        SLOT_W:0] outstanding,
    output logic               [REPLAY_SLOTS-1:0] poison,
    output logic                                  scrub_idle_request,
    output logic                                  fill_done,
    output logic                                  scrub_correct,
    output logic                                  scrub_uncorrectable,
    output logic                                  mismatch
);

  localparam int unsigned BANK_W = $clog2(REPLAY_BANKS);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam logic [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_PTR_W'(QUEUE_DEPTH - 1);

  typedef struct packed {
    logic              inflight;
    logic [BANK_W-1:0] rotate;
    logic              last;
  } read_state_t;

  typedef struct packed {
    logic [QUEUE_PTR_W-1:0]   write_ptr;
    logic [QUEUE_PTR_W-1:0]   read_ptr;
    logic [QUEUE_COUNT_W-1:0] count;
  } queue_state_t;

  logic         [REPLAY_BANKS-1:0]                   wr_use;
  logic         [REPLAY_BANKS-1:0]                   rd_use;
  logic         [REPLAY_BANKS-1:0]                   bank_free;
  logic         [REPLAY_ROW_W-1:0]                   wr_row;
  logic         [REPLAY_ROW_W-1:0]                   rd_row;
  logic         [REPLAY_BANKS-1:0][      CODE_W-1:0] ram_code;
  logic         [REPLAY_BANKS-1:0]                   scrub_use;
  logic         [REPLAY_BANKS-1:0]                   scrub_we;
  logic         [REPLAY_BANKS-1:0][REPLAY_ROW_W-1:0] scrub_row;
  logic         [REPLAY_BANKS-1:0][      CODE_W-1:0] scrub_code;

  read_state_t                                       read_q;
  read_state_t                                       read_d;
  logic         [             2:0]                   read_mismatch;
  beat_code_t                                        read_beat;
  queue_state_t                                      queue_q;
  queue_state_t                                      queue_d;
  logic         [             2:0]                   queue_mismatch;
  beat_code_t   [ QUEUE_DEPTH-1:0]                   queue_data_q;
  logic                                              queue_push;
  logic                                              queue_pop;
  logic                                              queue_empty;
  logic                                              queue_full;
  logic                                              scrub_mismatch;

  assign wr_row = {wr_slot, wr_beat};
  assign rd_row = {rd_slot, rd_beat};

  // banks: qword k of slot s sits in bank (k + s) mod 4, row 4s + k/4
  for (genvar b = 0; b < REPLAY_BANKS; b++) begin : g_bank
    logic [      BANK_W-1:0] wr_qword;
    logic [      BANK_W-1:0] rd_qword;
    logic                    ram_en;
    logic                    ram_we;
    logic [REPLAY_ROW_W-1:0] ram_addr;
    logic [      CODE_W-1:0] ram_wdata;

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

    // new words come corrected from the transmitter
    assign ram_wdata = wr_use[b] ? wr_data[wr_qword] : scrub_code[b];

    ptd_ram_1p #(
        .WORDS(REPLAY_ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_code[b])
    );
  end

  ptd_scrubber #(
      .REPLAY_SLOTS(REPLAY_SLOTS)
  ) u_scrubber (
      .clk          (clk),
      .rst_n        (rst_n),
      .scrub_en     (scrub_en),
      .cut          (cut),
      .bank_free    (bank_free),
      .bank_write   (wr_use),
      .write_row    (wr_row),
      .read_code    (ram_code),
      .oldest_slot  (oldest_slot),
      .outstanding  (outstanding),
      .scrub_use    (scrub_use),
      .scrub_we     (scrub_we),
      .scrub_row    (scrub_row),
      .scrub_code   (scrub_code),
      .poison       (poison),
      .idle_request (scrub_idle_request),
      .fill_done    (fill_done),
      .correct      (scrub_correct),
      .uncorrectable(scrub_uncorrectable),
      .mismatch     (scrub_mismatch)
  );

  // replay read in flight
  always_comb begin
    read_d.inflight = rd_en && !rd_flush;
    read_d.rotate   = read_q.rotate;
    read_d.last     = read_q.last;
    if (rd_en) begin
      read_d.rotate = rd_slot[BANK_W-1:0];
      read_d.last   = (rd_beat == 2'd3);
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(read_state_t))
  ) u_read (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (read_d),
      .q       (read_q),
      .mismatch(read_mismatch)
  );

  // beat assembly, the unused qword of beat 3 is the code of zero
  always_comb begin
    read_beat = '0;
    for (int q = 0; q < REPLAY_BANKS; q++) begin
      logic [BANK_W-1:0] bank;
      bank = BANK_W'(q) + read_q.rotate;
      if (!(read_q.last && (q == REPLAY_BANKS - 1))) begin
        read_beat[q] = ram_code[bank];
      end
    end
  end

  // beats wait here across a stall of the lane
  assign queue_empty = (queue_q.count == '0);
  assign queue_full  = (queue_q.count == QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign queue_push  = read_q.inflight && !rd_flush && !queue_full;
  assign queue_pop   = rd_pop && !queue_empty;

  always_comb begin
    queue_d = queue_q;
    if (rd_flush) begin
      queue_d = '0;
    end else begin
      if (queue_push) begin
        queue_d.write_ptr = (queue_q.write_ptr == QUEUE_LAST) ? '0 : queue_q.write_ptr + 1'b1;
      end
      if (queue_pop) begin
        queue_d.read_ptr = (queue_q.read_ptr == QUEUE_LAST) ? '0 : queue_q.read_ptr + 1'b1;
      end
      if (queue_push != queue_pop) begin
        queue_d.count = queue_push ? queue_q.count + 1'b1 : queue_q.count - 1'b1;
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(queue_state_t))
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (queue_d),
      .q       (queue_q),
      .mismatch(queue_mismatch)
  );

  // queued beats are code words, decoded by the transmitter
  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_data_q[queue_q.write_ptr] <= read_beat;
    end
  end

  assign rd_valid = !queue_empty;
  assign rd_data  = queue_data_q[queue_q.read_ptr];

  assign mismatch = (|read_mismatch) || (|queue_mismatch) || scrub_mismatch;

endmodule
