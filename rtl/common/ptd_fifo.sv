module ptd_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   full,
    input  logic                   pop,
    output logic [      WIDTH-1:0] pop_data,
    output logic                   empty,
    output logic [$clog2(DEPTH):0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          do_push;
  logic                          do_pop;

  assign do_push = push && !full;
  assign do_pop  = pop && !empty;

  // storage, data only
  always_ff @(posedge clk) begin
    if (do_push) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      if (do_push != do_pop) begin
        count_q <= do_push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign pop_data = entry_q[read_ptr_q];
  assign empty    = (count_q == '0);
  assign full     = (count_q == COUNT_W'(DEPTH));
  assign count    = count_q;

endmodule
