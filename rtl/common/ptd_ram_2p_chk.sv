module ptd_ram_2p_chk #(
    parameter int unsigned WORDS = 64
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(WORDS)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(WORDS)-1:0] rd_addr
);

  // A flop that starts from a random value with its reset already low is only cleared at the first clock
  // edge in simulation, so the ports are not checked at that edge.
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  // the sram macros return undefined data for a read of the word written in the same cycle
  assert property (@(posedge clk) started_q && wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("ptd_ram_2p: read of address %0d in the cycle it is written", rd_addr);

endmodule

bind ptd_ram_2p ptd_ram_2p_chk #(
    .WORDS(WORDS)
) u_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
