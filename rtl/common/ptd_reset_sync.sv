module ptd_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic rs_reg_mismatch
);

  (* async_reg = "true" *) logic [1:0] release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[0], 1'b1};
    end
  end

  assign rst_sync_n = release_q[1];

  assign rs_reg_mismatch = 1'b0;

endmodule
