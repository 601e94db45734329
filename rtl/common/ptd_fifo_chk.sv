module ptd_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   push,
    input logic                   full,
    input logic                   pop,
    input logic                   empty,
    input logic [$clog2(DEPTH):0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;

  // handshake
  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("ptd_fifo: push while full");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("ptd_fifo: pop while empty");

  // flags follow the count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("ptd_fifo: count %0d above depth", count);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("ptd_fifo: empty flag disagrees with count");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)))
  else $error("ptd_fifo: full flag disagrees with count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("ptd_fifo: count did not follow push and pop");

  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> empty)
  else $error("ptd_fifo: not empty after flush");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({flush, push, pop}))
  else $error("ptd_fifo: unknown control input");

endmodule

bind ptd_fifo ptd_fifo_chk #(
    .DEPTH(DEPTH)
) u_ptd_fifo_chk (
    .clk  (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n(rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .flush(flush),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
