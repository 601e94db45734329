module ptd_scrubber
  import ptd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter  int unsigned PASS_BUDGET  = SCRUB_PASS_LIMIT / 2,
    parameter  int unsigned MARGIN       = 32,
    parameter  int unsigned REPLAY_SLOTS = ptd_pkg::REPLAY_SLOTS,
    localparam int unsigned SLOT_W       = $clog2(REPLAY_SLOTS),
    localparam int unsigned REPLAY_ROWS  = REPLAY_SLOTS * BEATS_PER_FLIT,
    localparam int unsigned REPLAY_ROW_W = $clog2(REPLAY_ROWS)
    // verilator lint_on VARHIDDEN
) (
    input  logic                                                    clk,
    input  ptd_pkg::rst_tree_t                                      rst_n,
    input  logic                                                    scrub_en,
    input  logic                                                    cut,
    // bank use by the new-flit write and the replay read
    input  logic               [REPLAY_BANKS-1:0]                   bank_free,
    input  logic               [REPLAY_BANKS-1:0]                   bank_write,
    input  logic               [REPLAY_ROW_W-1:0]                   write_row,
    // ram output, the cycle after a read
    input  logic               [REPLAY_BANKS-1:0][      CODE_W-1:0] read_code,
    // replay window
    input  logic               [      SLOT_W-1:0]                   oldest_slot,
    input  logic               [        SLOT_W:0]                   outstanding,
    // bank requests
    output logic               [REPLAY_BANKS-1:0]                   scrub_use,
    output logic               [REPLAY_BANKS-1:0]                   scrub_we,
    output logic               [REPLAY_BANKS-1:0][REPLAY_ROW_W-1:0] scrub_row,
    output logic               [REPLAY_BANKS-1:0][      CODE_W-1:0] scrub_code,
    // status
    output logic               [REPLAY_SLOTS-1:0]                   poison,
    output logic                                                    idle_request,
    output logic                                                    fill_done,
    output logic                                                    correct,
    output logic                                                    uncorrectable,
    output logic                                                    mismatch
);

  localparam int unsigned PTR_W = REPLAY_ROW_W + 1;
  localparam int unsigned TIMER_BITS = $clog2(PASS_BUDGET) + 2;
  localparam int unsigned SUM_W = TIMER_BITS + 2;
  localparam logic [TIMER_BITS-1:0] TIMER_MAX = '1;
  localparam logic [SUM_W-1:0] SUM_MARGIN = SUM_W'(MARGIN);
  localparam logic [SUM_W-1:0] SUM_BUDGET = SUM_W'(PASS_BUDGET);

  typedef struct packed {
    logic [PTR_W-1:0]        ptr;
    logic                    inflight;
    logic [REPLAY_ROW_W-1:0] inflight_row;
    logic                    pending;
    logic [REPLAY_ROW_W-1:0] pending_row;
  } walk_t;

  typedef struct packed {
    logic idle_request;
    logic correct;
    logic uncorrectable;
  } events_t;

  logic    [       PTR_W-1:0]                   fill_ptr_q;
  logic    [             2:0]                   fill_mismatch;
  logic                                         fill_step;
  logic                                         walk_on;
  logic    [  TIMER_BITS-1:0]                   timer_q;
  logic    [  TIMER_BITS-1:0]                   timer_d;
  logic    [             2:0]                   timer_mismatch;
  logic                                         pass_done;
  logic    [REPLAY_BANKS-1:0]                   bank_idle;
  logic    [REPLAY_BANKS-1:0]                   bank_late;
  logic    [REPLAY_BANKS-1:0]                   bank_correct;
  logic    [REPLAY_BANKS-1:0]                   bank_uncorrectable;
  logic    [REPLAY_BANKS-1:0][REPLAY_SLOTS-1:0] bank_poison;
  logic    [REPLAY_BANKS-1:0]                   bank_mismatch;
  logic    [REPLAY_SLOTS-1:0]                   poison_set;
  logic    [REPLAY_SLOTS-1:0]                   poison_q;
  logic    [REPLAY_SLOTS-1:0]                   poison_d;
  logic    [             2:0]                   poison_mismatch;
  events_t                                      ev_q;
  events_t                                      ev_d;
  logic    [             2:0]                   ev_mismatch;

  // initial zero fill
  assign fill_done = fill_ptr_q[REPLAY_ROW_W];
  assign fill_step = !fill_done && (&bank_free);

  ptd_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (fill_step),
      .d       (fill_ptr_q + 1'b1),
      .q       (fill_ptr_q),
      .mismatch(fill_mismatch)
  );

  assign walk_on = scrub_en && fill_done;

  // per-bank walk
  for (genvar b = 0; b < REPLAY_BANKS; b++) begin : g_bank
    walk_t               walk_q;
    walk_t               walk_d;
    logic  [        2:0] walk_mismatch;
    logic  [ CODE_W-1:0] pending_code_q;
    logic  [ CODE_W-1:0] corrected_code;
    logic  [QWORD_W-1:0] read_data;
    logic                read_single;
    logic                read_double;
    logic                do_read;
    logic                do_write;
    logic                written_now;
    logic                capture;
    logic  [ SLOT_W-1:0] slot;
    logic  [ SLOT_W-1:0] slot_offset;
    logic                word_used;
    logic                slot_live;
    logic  [  PTR_W+1:0] work_left;

    assign do_write = bank_free[b] && walk_q.pending && fill_done;
    assign do_read = walk_on && bank_free[b] && !walk_q.pending && !walk_q.inflight &&
        !walk_q.ptr[REPLAY_ROW_W];
    assign written_now = bank_write[b] && (write_row == walk_q.inflight_row);

    ptd_secded_dec u_dec (
        .code  (read_code[b]),
        .data  (read_data),
        .single(read_single),
        .double(read_double)
    );

    // slot of the word read, and whether it is live
    assign slot = walk_q.inflight_row[REPLAY_ROW_W-1:2];
    assign slot_offset = slot - oldest_slot;
    assign word_used = !((walk_q.inflight_row[1:0] == 2'd3) && (2'(b) == 2'(slot + SLOT_W'(3))));
    assign slot_live = word_used && ({1'b0, slot_offset} < outstanding);
    assign capture = walk_q.inflight && !written_now &&
        (read_single || (read_double && !slot_live));

    always_comb begin
      walk_d = walk_q;
      walk_d.inflight = do_read;
      if (do_read) begin
        walk_d.inflight_row = walk_q.ptr[REPLAY_ROW_W-1:0];
      end
      if (!walk_on || pass_done) begin
        walk_d.ptr = '0;
      end else if (do_read) begin
        walk_d.ptr = walk_q.ptr + 1'b1;
      end
      if (do_write) begin
        walk_d.pending = 1'b0;
      end
      if (walk_q.pending && bank_write[b] && (write_row == walk_q.pending_row)) begin
        walk_d.pending = 1'b0;
      end
      if (capture) begin
        walk_d.pending     = 1'b1;
        walk_d.pending_row = walk_q.inflight_row;
      end
    end

    ptd_tmr_reg #(
        .WIDTH($bits(walk_t))
    ) u_walk (
        .clk     (clk),
        .rst_n   (rst_n),
        .en      (1'b1),
        .d       (walk_d),
        .q       (walk_q),
        .mismatch(walk_mismatch)
    );

    assign bank_mismatch[b] = |walk_mismatch;

    // The corrected word waits as a code word, so an upset while it waits for a free cycle is
    // one more single error in the ram and never rewritten with fresh check bits.
    ptd_secded_enc u_enc (
        .data(read_data),
        .code(corrected_code)
    );

    // corrected word, or zero for a double error outside the window
    always_ff @(posedge clk) begin
      if (capture) begin
        pending_code_q <= read_single ? corrected_code : '0;
      end
    end

    assign bank_correct[b] = walk_q.inflight && !written_now && read_single;
    // a poisoned word is found again on every pass, count it once
    assign bank_uncorrectable[b] = walk_q.inflight && read_double && !(slot_live && poison_q[slot]);

    always_comb begin
      bank_poison[b] = '0;
      bank_poison[b][slot] = walk_q.inflight && !written_now && read_double && slot_live;
    end

    // bank request
    assign scrub_use[b] = !fill_done ? fill_step : (do_write || do_read);
    assign scrub_we[b] = !fill_done || do_write;
    assign scrub_row[b]  = !fill_done ? fill_ptr_q[REPLAY_ROW_W-1:0] :
        do_write ? walk_q.pending_row : walk_q.ptr[REPLAY_ROW_W-1:0];
    assign scrub_code[b] = fill_done ? pending_code_q : '0;

    // rows left, three cycles each at worst: read, decode, write-back
    assign work_left = (PTR_W + 2)'(REPLAY_ROWS) - (PTR_W + 2)'(walk_q.ptr);
    assign bank_idle[b] = walk_q.ptr[REPLAY_ROW_W] && !walk_q.inflight && !walk_q.pending;
    assign bank_late[b] = !bank_idle[b] &&
        (SUM_W'(timer_q) + SUM_W'(work_left) + SUM_W'({work_left, 1'b0}) + SUM_MARGIN >=
         SUM_BUDGET);
  end

  assign pass_done = &bank_idle;

  always_comb begin
    poison_set = '0;
    for (int b = 0; b < REPLAY_BANKS; b++) begin
      poison_set |= bank_poison[b];
    end
  end

  // pass timer
  always_comb begin
    timer_d = timer_q;
    if (!walk_on || pass_done) begin
      timer_d = '0;
    end else if (timer_q != TIMER_MAX) begin
      timer_d = timer_q + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(TIMER_BITS)
  ) u_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (timer_d),
      .q       (timer_q),
      .mismatch(timer_mismatch)
  );

  // poison marks
  always_comb begin
    poison_d = poison_q;
    if (cut) begin
      poison_d = '0;
    end else begin
      for (int s = 0; s < REPLAY_SLOTS; s++) begin
        if (|bank_write && (write_row[REPLAY_ROW_W-1:2] == SLOT_W'(s))) begin
          poison_d[s] = 1'b0;
        end else if (poison_set[s]) begin
          poison_d[s] = 1'b1;
        end
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH(REPLAY_SLOTS)
  ) u_poison (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (poison_d),
      .q       (poison_q),
      .mismatch(poison_mismatch)
  );

  // events
  always_comb begin
    ev_d.idle_request  = walk_on && |bank_late;
    ev_d.correct       = |bank_correct;
    ev_d.uncorrectable = |bank_uncorrectable;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(events_t))
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ev_d),
      .q       (ev_q),
      .mismatch(ev_mismatch)
  );

  assign poison = poison_q;
  assign idle_request = ev_q.idle_request;
  assign correct = ev_q.correct;
  assign uncorrectable = ev_q.uncorrectable;

  assign mismatch = (|fill_mismatch) || (|timer_mismatch) || (|poison_mismatch) ||
      (|ev_mismatch) || (|bank_mismatch);

endmodule
