module ptd_replay_buffer_chk
  import ptd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [REPLAY_BANKS-1:0] wr_use,
    input logic [REPLAY_BANKS-1:0] rd_use,
    input logic [REPLAY_BANKS-1:0] scrub_use,
    input logic                    rd_en,
    input logic                    rd_flush,
    input logic                    rd_pop,
    input logic                    rd_valid,
    input logic                    fill_done,
    input logic                    wr_en,
    input logic                    read_inflight,
    input logic                    queue_full,
    input logic                    queue_empty,
    input logic [             1:0] queue_count
);

  // one user per bank and cycle
  a_scrub_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_use & (wr_use | rd_use)) == '0)
  else $error("ptd_replay_buffer: scrubber on a busy bank");

  a_write_read :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_use & rd_use) == '0)
  else $error("ptd_replay_buffer: write and replay read on one bank");

  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_done |-> !wr_en && !rd_en)
  else $error("ptd_replay_buffer: access during the initial fill");

  // read queue
  a_read_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && rd_flush))
  else $error("ptd_replay_buffer: read issued with a flush");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> rd_valid)
  else $error("ptd_replay_buffer: pop of an empty read queue");

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight && !rd_flush |-> !queue_full)
  else $error("ptd_replay_buffer: decoded beat with the read queue full");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 2'd2)
  else $error("ptd_replay_buffer: read queue count %0d", queue_count);

  a_queue_step :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_flush |=> queue_count == $past(
      queue_count
  ) + 2'($past(
      read_inflight && !rd_flush
  )) - 2'($past(
      rd_pop
  )))
  else $error("ptd_replay_buffer: read queue count did not follow push and pop");

  a_queue_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rd_flush |=> queue_empty)
  else $error("ptd_replay_buffer: read queue not empty after a flush");

endmodule

bind ptd_replay_buffer ptd_replay_buffer_chk u_ptd_replay_buffer_chk (
    .clk          (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n        (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .wr_use       (wr_use),
    .rd_use       (rd_use),
    .scrub_use    (scrub_use),
    .rd_en        (rd_en),
    .rd_flush     (rd_flush),
    .rd_pop       (rd_pop),
    .rd_valid     (rd_valid),
    .fill_done    (fill_done),
    .wr_en        (wr_en),
    .read_inflight(read_q.inflight),
    .queue_full   (queue_full),
    .queue_empty  (queue_empty),
    .queue_count  (queue_q.count)
);
