module ptd_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic                                 clk,
    input  ptd_pkg::rst_tree_t                   rst_n,
    input  logic                                 flush,
    input  logic                                 push,
    input  logic               [      WIDTH-1:0] push_data,
    output logic                                 full,
    input  logic                                 pop,
    output logic               [      WIDTH-1:0] pop_data,
    output logic                                 empty,
    output logic               [$clog2(DEPTH):0] count,
    output logic                                 mismatch
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  typedef struct packed {
    logic [PTR_W-1:0]   write_ptr;
    logic [PTR_W-1:0]   read_ptr;
    logic [COUNT_W-1:0] count;
  } pointers_t;

  logic      [DEPTH-1:0][WIDTH-1:0] entry_q;
  pointers_t                        pointers_q;
  pointers_t                        pointers_d;
  logic      [      2:0]            pointers_mismatch;
  logic                             do_push;
  logic                             do_pop;

  assign do_push = push && !full;
  assign do_pop  = pop && !empty;

  // storage, data only
  always_ff @(posedge clk) begin
    if (do_push) begin
      entry_q[pointers_q.write_ptr] <= push_data;
    end
  end

  // pointers and count
  always_comb begin
    pointers_d = pointers_q;
    if (flush) begin
      pointers_d = '0;
    end else begin
      if (do_push) begin
        pointers_d.write_ptr = (pointers_q.write_ptr == LAST_PTR) ? '0 : pointers_q.write_ptr + 1'b1;
      end
      if (do_pop) begin
        pointers_d.read_ptr = (pointers_q.read_ptr == LAST_PTR) ? '0 : pointers_q.read_ptr + 1'b1;
      end
      if (do_push != do_pop) begin
        pointers_d.count = do_push ? pointers_q.count + 1'b1 : pointers_q.count - 1'b1;
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (pointers_d),
      .q       (pointers_q),
      .mismatch(pointers_mismatch)
  );

  assign pop_data = entry_q[pointers_q.read_ptr];
  assign empty    = (pointers_q.count == '0);
  assign full     = (pointers_q.count == COUNT_W'(DEPTH));
  assign count    = pointers_q.count;
  assign mismatch = |pointers_mismatch;

endmodule
