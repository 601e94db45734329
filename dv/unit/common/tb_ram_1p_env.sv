module tb_ram_1p_env #(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 1000
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model          [WORDS];
  logic              written        [WORDS];
  logic [ WIDTH-1:0] expected;
  logic              expected_valid;

  ptd_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (tb_ram.clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected_valid = 1'b0;
    foreach (written[i]) written[i] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge tb_ram.clk);

      // read data is held until the next read
      if (expected_valid) begin
        tb_ram.checks++;
        if (rdata !== expected) begin
          tb_ram.errors++;
          if (tb_ram.errors <= 10) begin
            $error("1p %0dx%0d: read %0h, expected %0h", WORDS, WIDTH, rdata, expected);
          end
        end
      end

      en    = ($urandom_range(3) != 0);
      we    = ($urandom_range(1) == 0);
      addr  = ADDR_W'($urandom_range(WORDS - 1));
      wdata = random_word();

      @(posedge tb_ram.clk);
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expected       = model[addr];
        expected_valid = written[addr];
      end
    end

    tb_ram.done++;
  end

endmodule
