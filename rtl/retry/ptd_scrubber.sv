module ptd_scrubber
  import ptd_pkg::*;
#(
    parameter int unsigned PASS_BUDGET = SCRUB_PASS_LIMIT / 2,
    parameter int unsigned MARGIN      = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      scrub_en,
    input  logic                                      cut,
    // bank use by the new-flit write and the replay read
    input  logic [REPLAY_BANKS-1:0]                   bank_free,
    input  logic [REPLAY_BANKS-1:0]                   bank_write,
    input  logic [REPLAY_ROW_W-1:0]                   write_row,
    // decoded read data, the cycle after a read
    input  logic [REPLAY_BANKS-1:0][     QWORD_W-1:0] read_data,
    input  logic [REPLAY_BANKS-1:0]                   read_single,
    input  logic [REPLAY_BANKS-1:0]                   read_double,
    // replay window
    input  logic [      SLOT_W-1:0]                   oldest_slot,
    input  logic [        SLOT_W:0]                   outstanding,
    // bank requests
    output logic [REPLAY_BANKS-1:0]                   scrub_use,
    output logic [REPLAY_BANKS-1:0]                   scrub_we,
    output logic [REPLAY_BANKS-1:0][REPLAY_ROW_W-1:0] scrub_row,
    output logic [REPLAY_BANKS-1:0][     QWORD_W-1:0] scrub_data,
    // status
    output logic [REPLAY_SLOTS-1:0]                   poison,
    output logic                                      idle_request,
    output logic                                      fill_done,
    output logic                                      correct,
    output logic                                      uncorrectable
);

  localparam int unsigned PTR_W = REPLAY_ROW_W + 1;
  localparam int unsigned TIMER_BITS = $clog2(PASS_BUDGET) + 2;
  localparam int unsigned SUM_W = TIMER_BITS + 2;
  localparam logic [TIMER_BITS-1:0] TIMER_MAX = '1;
  localparam logic [SUM_W-1:0] SUM_MARGIN = SUM_W'(MARGIN);
  localparam logic [SUM_W-1:0] SUM_BUDGET = SUM_W'(PASS_BUDGET);

  typedef struct packed {
    logic                    valid;
    logic [REPLAY_ROW_W-1:0] row;
    logic [QWORD_W-1:0]      data;
  } pending_t;

  logic [       PTR_W-1:0]                   fill_ptr_q;
  logic                                      fill_step;
  logic                                      walk_on;
  logic [  TIMER_BITS-1:0]                   timer_q;
  logic                                      pass_done;
  logic [REPLAY_BANKS-1:0]                   bank_idle;
  logic [REPLAY_BANKS-1:0]                   bank_late;
  logic [REPLAY_BANKS-1:0]                   bank_correct;
  logic [REPLAY_BANKS-1:0]                   bank_uncorrectable;
  logic [REPLAY_BANKS-1:0][REPLAY_SLOTS-1:0] bank_poison;
  logic [REPLAY_SLOTS-1:0]                   poison_set;
  logic [REPLAY_SLOTS-1:0]                   poison_q;
  logic                                      idle_request_q;
  logic                                      correct_q;
  logic                                      uncorrectable_q;

  // initial zero fill
  assign fill_done = fill_ptr_q[REPLAY_ROW_W];
  assign fill_step = !fill_done && (&bank_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr_q <= '0;
    end else if (fill_step) begin
      fill_ptr_q <= fill_ptr_q + 1'b1;
    end
  end

  assign walk_on = scrub_en && fill_done;

  // per-bank walk
  for (genvar b = 0; b < REPLAY_BANKS; b++) begin : g_bank
    logic     [       PTR_W-1:0] ptr_q;
    logic                        inflight_q;
    logic     [REPLAY_ROW_W-1:0] inflight_row_q;
    pending_t                    pending_q;
    pending_t                    pending_d;
    logic                        do_read;
    logic                        do_write;
    logic                        written_now;
    logic     [      SLOT_W-1:0] slot;
    logic     [      SLOT_W-1:0] slot_offset;
    logic                        word_used;
    logic                        slot_live;
    logic     [       PTR_W+1:0] work_left;

    assign do_write = bank_free[b] && pending_q.valid && fill_done;
    assign do_read = walk_on && bank_free[b] && !pending_q.valid && !inflight_q &&
        !ptr_q[REPLAY_ROW_W];
    assign written_now = bank_write[b] && (write_row == inflight_row_q);

    // slot of the word read, and whether it is live
    assign slot = inflight_row_q[REPLAY_ROW_W-1:2];
    assign slot_offset = slot - oldest_slot;
    assign word_used = !((inflight_row_q[1:0] == 2'd3) && (2'(b) == 2'(slot + SLOT_W'(3))));
    assign slot_live = word_used && ({1'b0, slot_offset} < outstanding);

    always_comb begin
      pending_d = pending_q;
      if (do_write) begin
        pending_d.valid = 1'b0;
      end
      if (pending_q.valid && bank_write[b] && (write_row == pending_q.row)) begin
        pending_d.valid = 1'b0;
      end
      if (inflight_q && !written_now) begin
        if (read_single[b]) begin
          pending_d = '{valid: 1'b1, row: inflight_row_q, data: read_data[b]};
        end else if (read_double[b] && !slot_live) begin
          pending_d = '{valid: 1'b1, row: inflight_row_q, data: '0};
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ptr_q          <= '0;
        inflight_q     <= 1'b0;
        inflight_row_q <= '0;
        pending_q      <= '0;
      end else begin
        inflight_q <= do_read;
        pending_q  <= pending_d;
        if (do_read) begin
          inflight_row_q <= ptr_q[REPLAY_ROW_W-1:0];
        end
        if (!walk_on || pass_done) begin
          ptr_q <= '0;
        end else if (do_read) begin
          ptr_q <= ptr_q + 1'b1;
        end
      end
    end

    assign bank_correct[b] = inflight_q && !written_now && read_single[b];
    // a poisoned word is found again on every pass, count it once
    assign bank_uncorrectable[b] = inflight_q && read_double[b] && !(slot_live && poison_q[slot]);

    always_comb begin
      bank_poison[b] = '0;
      bank_poison[b][slot] = inflight_q && !written_now && read_double[b] && slot_live;
    end

    // bank request
    assign scrub_use[b] = !fill_done ? fill_step : (do_write || do_read);
    assign scrub_we[b] = !fill_done || do_write;
    assign scrub_row[b]  = !fill_done ? fill_ptr_q[REPLAY_ROW_W-1:0] :
        do_write ? pending_q.row : ptr_q[REPLAY_ROW_W-1:0];
    assign scrub_data[b] = fill_done ? pending_q.data : '0;

    // rows left, three cycles each at worst: read, decode, write-back
    assign work_left = (PTR_W + 2)'(REPLAY_ROWS) - (PTR_W + 2)'(ptr_q);
    assign bank_idle[b] = ptr_q[REPLAY_ROW_W] && !inflight_q && !pending_q.valid;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!walk_on || pass_done) begin
      timer_q <= '0;
    end else if (timer_q != TIMER_MAX) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // poison marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= '0;
    end else if (cut) begin
      poison_q <= '0;
    end else begin
      for (int s = 0; s < REPLAY_SLOTS; s++) begin
        if (|bank_write && (write_row[REPLAY_ROW_W-1:2] == SLOT_W'(s))) begin
          poison_q[s] <= 1'b0;
        end else if (poison_set[s]) begin
          poison_q[s] <= 1'b1;
        end
      end
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_request_q  <= 1'b0;
      correct_q       <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      idle_request_q  <= walk_on && |bank_late;
      correct_q       <= |bank_correct;
      uncorrectable_q <= |bank_uncorrectable;
    end
  end

  assign poison        = poison_q;
  assign idle_request  = idle_request_q;
  assign correct       = correct_q;
  assign uncorrectable = uncorrectable_q;

endmodule
