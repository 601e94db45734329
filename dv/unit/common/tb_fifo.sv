module tb_fifo;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned checks;
  int unsigned errors;
  int unsigned done;

  always #5 clk = ~clk;

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  tb_fifo_env #(
      .DEPTH (1),
      .WIDTH (8),
      .CYCLES(CYCLES)
  ) u_depth1 ();
  tb_fifo_env #(
      .DEPTH (4),
      .WIDTH (16),
      .CYCLES(CYCLES)
  ) u_depth4 ();
  tb_fifo_env #(
      .DEPTH (5),
      .WIDTH (33),
      .CYCLES(CYCLES)
  ) u_depth5 ();
  tb_fifo_env #(
      .DEPTH (16),
      .WIDTH (64),
      .CYCLES(CYCLES)
  ) u_depth16 ();

  initial begin
    wait (done == 4);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks >= 4 * CYCLES) begin
      $display("TEST PASSED");
    end else begin
      $error("fifo mismatches or too few checks");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
