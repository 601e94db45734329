`include "tb_upset.svh"

module tb_reset_sync;

  localparam int unsigned UPSETS = 600;
  localparam int unsigned RELEASE_EDGES = 2;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  ptd_pkg::rst_tree_t                       rst_tree_n;
  logic                                     rst_sync_n;
  logic                                     rs_reg_mismatch;
  logic               [`TB_UPSET_MAX_W-1:0] tb_upset_word;
  int                                       errors = 0;
  int                                       checks = 0;
  int                                       upsets = 0;
  int                                       mismatch_cycles = 0;
  int                                       copy_hits             [3];
  int                                       stage_hits            [2];
  bit                                       hold_high = 1'b0;
  bit                                       count_mismatch = 1'b0;
  bit                                       tree_may_fall         [3] = '{default: 1'b0};

  ptd_reset_sync u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_tree_n     (rst_tree_n),
      .rs_reg_mismatch(rs_reg_mismatch)
  );

  always #5 clk = ~clk;

  assign rst_sync_n = rst_tree_n.voted_n;

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", text);
    end
  endtask

  // the vote must never fall while the reset input is high, and a tree only for its own upset
  always @(negedge rst_sync_n) begin
    if (hold_high) check(1'b0, $sformatf("output fell at %0t with rst_n high", $time));
  end

  for (genvar k = 0; k < 3; k++) begin : g_tree
    always @(negedge rst_tree_n.copy_n[k]) begin
      if (hold_high && !tree_may_fall[k])
        check(1'b0, $sformatf("tree %0d fell at %0t with rst_n high", k, $time));
    end
  end

  // every tree equals the vote at each edge outside an upset, so the three release together
  always @(posedge clk) begin
    #1;
    if (!tree_may_fall[0] && !tree_may_fall[1] && !tree_may_fall[2])
      check(rst_tree_n.copy_n === {3{rst_sync_n}}, $sformatf(
            "trees %b differ from vote %b at %0t", rst_tree_n.copy_n, rst_sync_n, $time));
  end

  always @(posedge clk) begin
    if (rs_reg_mismatch === 1'b1) begin
      if (count_mismatch) mismatch_cycles++;
      else check(1'b0, $sformatf("mismatch reported at %0t outside an upset", $time));
    end
  end

  // asynchronous assertion, output low at once
  task automatic assert_reset();
    #($urandom_range(1, 8));
    hold_high = 1'b0;
    rst_n = 1'b0;
    #1;
    check(rst_tree_n === '0, "a net not low at once when rst_n falls");
    repeat (3) @(posedge clk);
    check(rst_tree_n === '0 && rs_reg_mismatch === 1'b0, "a net or mismatch high in reset");
  endtask

  // release between edges, then the first stage of late_copies copies resolves a cycle late
  task automatic release_reset(int late_copies);
    int edges = 0;
    int first = $urandom_range(0, 2);
    @(negedge clk);
    #($urandom_range(1, 4));
    rst_n = 1'b1;
    @(posedge clk);
    edges++;
    #1;
    for (int k = 0; k < late_copies; k++) begin
      `TB_UPSET(u_dut, (first + k) % 3, 0)
    end
    while (rst_sync_n !== 1'b1 && edges < 10) begin
      check(rst_sync_n === 1'b0, "output unknown during release");
      @(posedge clk);
      edges++;
      #1;
    end
    check(edges == RELEASE_EDGES + ((late_copies > 1) ? 1 : 0), $sformatf(
          "release after %0d edges with %0d late copies", edges, late_copies));
    hold_high = 1'b1;
    repeat (3) @(posedge clk);
    check(rst_tree_n === '1, "a net low after release");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    copy_hits  = '{default: 0};
    stage_hits = '{default: 0};

    repeat (3) @(posedge clk);
    #1;
    check(rst_sync_n === 1'b0, "output high in reset");

    // clean releases and releases with late first stages
    for (int round = 0; round < 12; round++) begin
      release_reset(round % 3);
      assert_reset();
    end

    // upsets while out of reset
    release_reset(0);
    count_mismatch = 1'b1;
    for (int i = 0; i < UPSETS; i++) begin
      int copy;
      int stage;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      copy = $urandom_range(0, 2);
      stage = $urandom_range(0, 1);
      tree_may_fall[copy] = 1'b1;
      `TB_UPSET(u_dut, copy, stage)
      upsets++;
      copy_hits[copy]++;
      stage_hits[stage]++;
      check(rst_sync_n === 1'b1, "output low after an upset");

      // an upset second stage pulls its own tree low until the next edge, a first stage none
      for (int k = 0; k < 3; k++)
      check(rst_tree_n.copy_n[k] === ((k == copy && stage == 1) ? 1'b0 : 1'b1), $sformatf(
            "tree %0d is %b after an upset of copy %0d stage %0d",
            k,
            rst_tree_n.copy_n[k],
            copy,
            stage
            ));
      @(posedge clk);
      #1;
      check(rst_tree_n === '1, $sformatf("nets %b a cycle after an upset", rst_tree_n));
      tree_may_fall[copy] = 1'b0;
    end
    repeat (2) @(posedge clk);
    count_mismatch = 1'b0;
    check(mismatch_cycles == upsets, $sformatf(
          "%0d mismatch cycles for %0d upsets", mismatch_cycles, upsets));
    for (int k = 0; k < 3; k++) check(copy_hits[k] > 0, $sformatf("copy %0d never upset", k));
    for (int k = 0; k < 2; k++) check(stage_hits[k] > 0, $sformatf("stage %0d never upset", k));

    // reset again after the upsets
    assert_reset();
    release_reset(1);

    $display("%0d upsets, %0d checks, %0d errors", upsets, checks, errors);
    if (checks < 100) begin
      errors++;
      $error("only %0d checks", checks);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
