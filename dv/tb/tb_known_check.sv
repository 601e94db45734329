`timescale 1ns / 1ps

module tb_known_check #(
    parameter int Die = 0,
    parameter int Width = 1,
    parameter int QualifiedWidth = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [         Width-1:0] controls,
    input  logic [QualifiedWidth-1:0] qualified,
    input  logic [QualifiedWidth-1:0] qualifiers,
    output int                        unknown,
    output int                        checked,
    output int                        unqualified_unknown
);

  logic was_running = 1'b0;

  initial begin
    unknown = 0;
    checked = 0;
    unqualified_unknown = 0;
  end

  // valid, ready and interrupt outputs are known in every cycle out of reset, and last and error flags
  // whenever their valid or ready is high
  always @(posedge clk) begin
    if (was_running && rst_n === 1'b1) begin
      checked++;
      if ($isunknown(
              controls
          ) || $isunknown(
              qualified & qualifiers
          ) || $isunknown(
              qualifiers
          )) begin
        unknown++;
        // the test fails on the count, because a planted unknown value is counted too
        if (unknown <= 5)
          $display(
              "die %0d: unknown control output %b, qualified %b under %b (%0t)",
              Die,
              controls,
              qualified,
              qualifiers,
              $time
          );
      end
      if ($isunknown(qualified)) unqualified_unknown++;
    end
    was_running <= rst_n === 1'b1;
  end

endmodule
