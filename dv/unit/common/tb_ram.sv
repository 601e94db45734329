module tb_ram;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned INSTANCES = 9;

  logic        clk = 1'b0;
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
  end

  // replay bank, a small flop array, a tall array
  tb_ram_1p_env #(
      .WORDS (128),
      .WIDTH (72),
      .CYCLES(CYCLES)
  ) u_replay_bank ();
  tb_ram_1p_env #(
      .WORDS (32),
      .WIDTH (40),
      .CYCLES(CYCLES)
  ) u_small_1p ();
  tb_ram_1p_env #(
      .WORDS (2000),
      .WIDTH (40),
      .CYCLES(CYCLES)
  ) u_tall_1p ();
  tb_ram_1p_env #(
      .WORDS (256),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_wide_1p ();

  // receive buffer, ingress buffers, a tall array
  tb_ram_2p_env #(
      .WORDS (64),
      .WIDTH (432),
      .CYCLES(CYCLES)
  ) u_receive ();
  tb_ram_2p_env #(
      .WORDS (32),
      .WIDTH (336),
      .CYCLES(CYCLES)
  ) u_ingress32 ();
  tb_ram_2p_env #(
      .WORDS (16),
      .WIDTH (336),
      .CYCLES(CYCLES)
  ) u_ingress16 ();
  tb_ram_2p_env #(
      .WORDS (1500),
      .WIDTH (20),
      .CYCLES(CYCLES)
  ) u_tall_2p ();
  tb_ram_2p_env #(
      .WORDS (16),
      .WIDTH (16),
      .CYCLES(CYCLES)
  ) u_small_2p ();

  initial begin
    wait (done == INSTANCES);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks >= INSTANCES * CYCLES / 8) begin
      $display("TEST PASSED");
    end else begin
      $error("ram mismatches or too few checks");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
