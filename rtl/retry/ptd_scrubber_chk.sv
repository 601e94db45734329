module ptd_scrubber_chk
  import ptd_pkg::*;
#(
    parameter int unsigned PASS_BUDGET = SCRUB_PASS_LIMIT / 2,
    parameter int unsigned TIMER_BITS  = 14
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    walk_on,
    input logic [  TIMER_BITS-1:0] timer_q,
    input logic [REPLAY_BANKS-1:0] scrub_use,
    input logic [REPLAY_BANKS-1:0] scrub_we,
    input logic [REPLAY_BANKS-1:0] bank_free,
    input logic                    fill_done,
    input logic                    idle_request,
    input logic [REPLAY_BANKS-1:0] bank_correct,
    input logic [REPLAY_BANKS-1:0] bank_uncorrectable,
    input logic [REPLAY_BANKS-1:0] writeback_dropped
);

  // a pass ends within its budget, so every word is read within the limit
  a_pass_budget :
  assert property (@(posedge clk) disable iff (!rst_n) timer_q < TIMER_BITS'(PASS_BUDGET))
  else $error("ptd_scrubber: pass still running after %0d cycles", timer_q);

  a_free_only :
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_use & ~bank_free) == '0)
  else $error("ptd_scrubber: bank used while not free");

  a_we_used :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> (scrub_we & ~scrub_use) == '0)
  else $error("ptd_scrubber: write strobe without a bank request");

  a_idle_request_walk :
  assert property (@(posedge clk) disable iff (!rst_n) idle_request |-> $past(walk_on))
  else $error("ptd_scrubber: idle request while the walk is off");

  // cover points
  c_scrub_single_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_correct[0]);

  c_scrub_single_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_correct[1]);

  c_scrub_single_bank2 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_correct[2]);

  c_scrub_single_bank3 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_correct[3]);

  c_scrub_double_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_uncorrectable[0]);

  c_scrub_double_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_uncorrectable[1]);

  c_scrub_double_bank2 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_uncorrectable[2]);

  c_scrub_double_bank3 :
  cover property (@(posedge clk) disable iff (!rst_n) bank_uncorrectable[3]);

  c_writeback_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) writeback_dropped != '0);

endmodule

bind ptd_scrubber ptd_scrubber_chk #(
    .PASS_BUDGET(PASS_BUDGET),
    .TIMER_BITS (TIMER_BITS)
) u_ptd_scrubber_chk (
    .clk(clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n(rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .walk_on(walk_on),
    .timer_q(timer_q),
    .scrub_use(scrub_use),
    .scrub_we(scrub_we),
    .bank_free(bank_free),
    .fill_done(fill_done),
    .idle_request(idle_request),
    .bank_correct(bank_correct),
    .bank_uncorrectable(bank_uncorrectable),
    // a pending write-back cleared by a newer write of its row
    .writeback_dropped({
      g_bank[3].walk_q.pending && bank_write[3] && (write_row == g_bank[3].walk_q.pending_row),
      g_bank[2].walk_q.pending && bank_write[2] && (write_row == g_bank[2].walk_q.pending_row),
      g_bank[1].walk_q.pending && bank_write[1] && (write_row == g_bank[1].walk_q.pending_row),
      g_bank[0].walk_q.pending && bank_write[0] && (write_row == g_bank[0].walk_q.pending_row)
    })
);
