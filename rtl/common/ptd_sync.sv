module ptd_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic                           clk,
    input  ptd_pkg::rst_tree_t             rst_n,
    input  logic               [WIDTH-1:0] async_in,
    output logic               [WIDTH-1:0] sync_out
);

  (* async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], async_in};
    end
  end

  assign sync_out = stage_q[STAGES-1];

endmodule
