module ptd_reset_window #(
    parameter bit ASSUME = 1'b0
) (
    input logic               clk,
    input ptd_pkg::rst_tree_t rst_n,
    input logic               quiet
);

  logic released_q;
  logic window;

  // reset cycles and the first cycle after the release
  always_ff @(posedge clk) begin
    released_q <= rst_n.voted_n;
  end

  assign window = !rst_n.voted_n || !released_q;

  // proved where the link state machine drives the signal, assumed where a unit takes it
  if (ASSUME) begin : g_assume
    always_comb begin
      if (window) assume (quiet);
    end
  end else begin : g_assert
    always_comb begin
      if (window) a_quiet : assert (quiet);
    end
  end

endmodule
