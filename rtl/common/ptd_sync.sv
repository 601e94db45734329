module ptd_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic                           clk,
    input  ptd_pkg::rst_tree_t             rst_n,
    input  logic               [WIDTH-1:0] async_in,
    output logic               [WIDTH-1:0] sync_out
);

  // three whole chains, each on its own copy net, voted after the last stage
  (* keep = "true", async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] copy0_q;
  (* keep = "true", async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] copy1_q;
  (* keep = "true", async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] copy2_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] mismatch;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n.copy_n[0]) begin
    if (!rst_n.copy_n[0]) begin
      copy0_q <= '0;
    end else begin
      copy0_q <= {copy0_q[STAGES-2:0], async_in};
    end
  end

  always_ff @(posedge clk or negedge rst_n.copy_n[1]) begin
    if (!rst_n.copy_n[1]) begin
      copy1_q <= '0;
    end else begin
      copy1_q <= {copy1_q[STAGES-2:0], async_in};
    end
  end

  always_ff @(posedge clk or negedge rst_n.copy_n[2]) begin
    if (!rst_n.copy_n[2]) begin
      copy2_q <= '0;
    end else begin
      copy2_q <= {copy2_q[STAGES-2:0], async_in};
    end
  end

  // The chains may resolve one input change in different cycles, so they report no mismatch. The vote of
  // a single change is still monotonic.
  ptd_tmr_voter #(
      .WIDTH(WIDTH)
  ) u_voter (
      .copy0   (copy0_q[STAGES-1]),
      .copy1   (copy1_q[STAGES-1]),
      .copy2   (copy2_q[STAGES-1]),
      .voted   (sync_out),
      .mismatch(mismatch)
  );

endmodule
