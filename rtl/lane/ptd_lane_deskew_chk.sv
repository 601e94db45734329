module ptd_lane_deskew_chk
  import ptd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              lg_valid,
    input logic                              marker_q,
    input logic                              overflow_q,
    input logic                              flush,
    input logic                              full,
    input logic                              pop,
    input logic                              head_valid,
    input logic [$clog2(DESKEW_DEPTH+1)-1:0] count_q
);

  // a word that meets a full fifo is dropped and marks the lane, which stops the deskew
  a_overflow_marked :
  assert property (@(posedge clk) disable iff (!rst_n || flush) lg_valid && marker_q && full |=> overflow_q)
  else $error("lane deskew: dropped word not marked");

  a_no_pop_after_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_q |-> !pop)
  else $error("lane deskew: read after a dropped word");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("lane deskew: read from an empty fifo");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= ($clog2(
      DESKEW_DEPTH + 1
  ))'(DESKEW_DEPTH))
  else $error("lane deskew: fill count out of range");

endmodule

bind ptd_lane_deskew ptd_lane_deskew_chk u_lane_deskew_chk (
    .clk       (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n     (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .lg_valid  (lg_valid),
    .marker_q  (st_q.marker),
    .overflow_q(st_q.overflow),
    .flush     (flush),
    .full      (full),
    .pop       (pop),
    .head_valid(head_valid),
    .count_q   (st_q.count)
);
