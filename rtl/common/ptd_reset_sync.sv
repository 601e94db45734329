module ptd_reset_sync (
    input  logic               clk,
    input  logic               rst_n,
    output ptd_pkg::rst_tree_t rst_tree_n,
    output logic               rs_reg_mismatch
);

  localparam int unsigned STAGES = 2;

  // copy k holds {second stage, first stage} of synchronizer k
  (* keep = "true", async_reg = "true" *)logic [STAGES-1:0] copy0_q;
  (* keep = "true", async_reg = "true" *)logic [STAGES-1:0] copy1_q;
  (* keep = "true", async_reg = "true" *)logic [STAGES-1:0] copy2_q;
  logic [STAGES-1:0] voted;
  logic [       2:0] mismatch;

  ptd_tmr_voter #(
      .WIDTH(STAGES)
  ) u_voter (
      .copy0   (copy0_q),
      .copy1   (copy1_q),
      .copy2   (copy2_q),
      .voted   (voted),
      .mismatch(mismatch)
  );

  // Every second stage loads the vote of the first stages, so the three trees release in the same cycle
  // even when one first stage sees the release a cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy0_q <= '0;
      copy1_q <= '0;
      copy2_q <= '0;
    end else begin
      copy0_q <= {voted[STAGES-2:0], 1'b1};
      copy1_q <= {voted[STAGES-2:0], 1'b1};
      copy2_q <= {voted[STAGES-2:0], 1'b1};
    end
  end

  // one tree per copy, and the vote for plain counters
  assign rst_tree_n.copy_n[0] = copy0_q[STAGES-1];
  assign rst_tree_n.copy_n[1] = copy1_q[STAGES-1];
  assign rst_tree_n.copy_n[2] = copy2_q[STAGES-1];
  assign rst_tree_n.voted_n = voted[STAGES-1];

  // first stages may differ for a cycle while the reset is released
  assign rs_reg_mismatch = rst_tree_n.voted_n && (|mismatch);

endmodule
