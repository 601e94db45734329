`timescale 1ns / 1ps

module tb_reset_check #(
  parameter int Die = 0,
  parameter int Width = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic [Width-1:0] outputs,
  output int              errors
);

  logic was_reset = 1'b1;

  initial errors = 0;


  // every ready and valid output is low in reset and at the first edge after it
  always @(posedge clk) begin
    if ((rst_n !== 1'b1 || was_reset) && outputs !== '0) begin
      errors++;
      if (errors <= 5) $error("die %0d: ready or valid output %b in reset or the first cycle after it", Die, outputs);
    end
    was_reset <= rst_n !== 1'b1;
  end

endmodule
