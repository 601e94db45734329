`timescale 1ns / 1ps

module tb_reset_check #(
    parameter int Die = 0,
    parameter int Width = 1,
    parameter int OfferWidth = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     Width-1:0] outputs,
    input  logic [OfferWidth-1:0] offers,
    output int                    errors,
    output int                    checked,
    output logic [OfferWidth-1:0] first_offers
);

  logic was_reset = 1'b1;
  logic started = 1'b0;

  initial begin
    errors = 0;
    checked = 0;
    first_offers = '0;
  end

  // every ready and valid output is low in reset and at the first edge after it
  // the first edge after power-up is skipped: with a random start state, a flop whose reset comes from a
  // synchronizer that starts at zero sees no reset edge, so it clears only at the first clock edge.
  always @(posedge clk) begin
    started <= 1'b1;
    if (started && (rst_n !== 1'b1 || was_reset)) checked++;
    if (started && (rst_n !== 1'b1 || was_reset) && outputs !== '0) begin
      errors++;
      if (errors <= 5)
        $display(
            "Error: die %0d: ready or valid output %b in reset or at the first edge after it (%0t)",
            Die,
            outputs,
            $time
        );
    end
    // the valid inputs that the fabric offered at the first edge after reset
    if (was_reset && rst_n === 1'b1) first_offers <= offers;
    was_reset <= rst_n !== 1'b1;
  end

  // cover points
  // A die reset under traffic is one that starts while the fabric offers a transfer, after the die has run.
  logic ran = 1'b0;
  logic offered = 1'b0;
  logic reset_access;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      ran <= started;
      offered <= offers != '0;
    end
  end

  assign reset_access = was_reset && rst_n === 1'b1 && ran && offered && offers != '0;

  if (Die == 0) begin : g_die0_cover
    c_reset_traffic_access_die0 :
    cover property (@(posedge clk) reset_access);
  end else begin : g_die1_cover
    c_reset_traffic_access_die1 :
    cover property (@(posedge clk) reset_access);
  end

endmodule
