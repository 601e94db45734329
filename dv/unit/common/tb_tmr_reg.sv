module tb_tmr_reg;

  localparam int unsigned WIDTH = 8;
  localparam logic [WIDTH-1:0] RESET = 8'hA5;
  localparam int unsigned RANDOM_CYCLES = 4000;

  logic                           clk = 1'b0;
  ptd_pkg::rst_tree_t             rst_tree_n = '0;
  logic                           en = 1'b0;
  logic               [WIDTH-1:0] d = '0;
  logic               [WIDTH-1:0] q;
  logic               [      2:0] mismatch;

  // reference register, cleared only when every copy net is low
  logic               [WIDTH-1:0] model_q = RESET;
  int                             errors = 0;
  int                             checks = 0;
  int                             mismatch_cycles       [3] = '{default: 0};
  bit                             count_mismatch = 1'b0;
  bit                             checking = 1'b0;
  bit                             armed = 1'b0;
  int                             pulses = 0;
  int                             late_releases = 0;

  ptd_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_tree_n),
      .en      (en),
      .d       (d),
      .q       (q),
      .mismatch(mismatch)
  );

  always #5 clk = ~clk;

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%s", text);
    end
  endtask

  always @(posedge clk) begin
    if (rst_tree_n.copy_n == '0) model_q <= RESET;
    else if (en) model_q <= d;
  end

  // output against the reference and mismatch counted at every edge
  // A copy that starts from a random value with its net already low is cleared only at the first
  // edge, so mismatch is watched from the end of the first reset.
  always @(posedge clk) begin
    if (checking)
      check(q === model_q, $sformatf("q %02h, reference %02h at %0t", q, model_q, $time));
    for (int k = 0; k < 3; k++) begin
      if (armed && mismatch[k] === 1'b1) begin
        if (count_mismatch) mismatch_cycles[k]++;
        else check(1'b0, $sformatf("mismatch %b outside a transient at %0t", mismatch, $time));
      end
    end
  end

  task automatic clear_counts();
    mismatch_cycles = '{default: 0};
  endtask

  // net k low from just after an edge to just after the edge that ends the last period
  task automatic pulse(int k, int periods);
    @(posedge clk);
    #1;
    rst_tree_n.copy_n[k] = 1'b0;
    repeat (periods) @(posedge clk);
    #1;
    rst_tree_n.copy_n[k] = 1'b1;
    pulses++;
  endtask

  // a held value other than RESET gives periods + 1 mismatch cycles on copy k and none elsewhere
  task automatic held_pulse(int k, int periods);
    @(negedge clk);
    en = 1'b1;
    d  = RESET ^ 8'(1 << $urandom_range(0, WIDTH - 1));
    @(negedge clk);
    en = 1'b0;
    d  = ~d;
    clear_counts();
    count_mismatch = 1'b1;
    pulse(k, periods);
    repeat (4) @(posedge clk);
    count_mismatch = 1'b0;
    for (int j = 0; j < 3; j++)
      check(mismatch_cycles[j] == ((j == k) ? periods + 1 : 0), $sformatf(
            "copy %0d: %0d mismatch cycles for a %0d-period transient on net %0d",
            j,
            mismatch_cycles[j],
            periods,
            k
            ));
  endtask

  // a held value equal to RESET is not disturbed at all
  task automatic quiet_pulse(int k);
    @(negedge clk);
    en = 1'b1;
    d  = RESET;
    @(negedge clk);
    en = 1'b0;
    clear_counts();
    count_mismatch = 1'b1;
    pulse(k, 1);
    repeat (4) @(posedge clk);
    count_mismatch = 1'b0;
    check(mismatch_cycles.sum() == 0, $sformatf(
          "%0d mismatch cycles for a transient on net %0d over the reset value",
          mismatch_cycles.sum(),
          k
          ));
  endtask

  // reset of all copies, then net k released one cycle after the others, with a load at the first edge
  task automatic late_release(int k);
    @(negedge clk);
    checking = 1'b0;
    rst_tree_n.copy_n = '0;
    en = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    check(q === RESET, $sformatf("q %02h in reset", q));
    checking = 1'b1;
    rst_tree_n.copy_n = 3'b111 & ~(3'b001 << k);
    clear_counts();
    count_mismatch = 1'b1;
    @(negedge clk);
    en = 1'b1;
    d  = ~RESET;
    @(posedge clk);
    #1;
    rst_tree_n.copy_n[k] = 1'b1;
    @(negedge clk);
    en = 1'b0;
    repeat (4) @(posedge clk);
    count_mismatch = 1'b0;
    for (int j = 0; j < 3; j++)
      check(mismatch_cycles[j] == ((j == k) ? 1 : 0), $sformatf(
            "copy %0d: %0d mismatch cycles after net %0d was released a cycle late",
            j,
            mismatch_cycles[j],
            k
            ));
    late_releases++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // reset value while every net is low
    repeat (3) @(posedge clk);
    #1;
    check(q === RESET && mismatch === '0, $sformatf("q %02h mismatch %b in reset", q, mismatch));
    armed = 1'b1;
    @(negedge clk);
    rst_tree_n = '1;
    checking   = 1'b1;

    // a pulse on one net at a time, on the voted net, and over a held reset value
    for (int k = 0; k < 3; k++) begin
      for (int periods = 1; periods <= 3; periods++) held_pulse(k, periods);
      quiet_pulse(k);
    end
    @(negedge clk);
    rst_tree_n.voted_n = 1'b0;
    count_mismatch = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_tree_n.voted_n = 1'b1;

    // one net released a cycle late after a full reset
    for (int k = 0; k < 3; k++) late_release(k);

    // random loads with pulses of random nets, the output must follow the reference throughout
    count_mismatch = 1'b1;
    fork
      begin
        for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
          @(negedge clk);
          en = ($urandom_range(0, 3) != 0);
          d  = 8'($urandom);
        end
      end
      begin
        while (pulses < 200) begin
          repeat ($urandom_range(2, 12)) @(posedge clk);
          pulse($urandom_range(0, 2), $urandom_range(1, 3));
        end
      end
    join
    count_mismatch = 1'b0;
    check(mismatch_cycles.sum() > 0, "no mismatch seen during the random pulses");

    $display("%0d pulses, %0d late releases, %0d checks, %0d errors", pulses, late_releases,
             checks, errors);
    if (checks < 1000) begin
      errors++;
      $error("only %0d checks", checks);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
