module tb_ram_2p_env #(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 1000
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model          [WORDS];
  logic              written        [WORDS];
  logic [ WIDTH-1:0] expected;
  logic              expected_valid;

  ptd_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (tb_ram.clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expected_valid = 1'b0;
    foreach (written[i]) written[i] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge tb_ram.clk);

      if (expected_valid) begin
        tb_ram.checks++;
        if (rd_data !== expected) begin
          tb_ram.errors++;
          if (tb_ram.errors <= 10) begin
            $error("2p %0dx%0d: read %0h, expected %0h", WORDS, WIDTH, rd_data, expected);
          end
        end
      end

      // a small address range makes reads right behind writes common
      wr_en   = ($urandom_range(1) == 0);
      rd_en   = ($urandom_range(1) == 0);
      wr_addr = ADDR_W'($urandom_range((cycle % 2 == 0) ? 3 : WORDS - 1));
      rd_addr = ADDR_W'($urandom_range((cycle % 2 == 0) ? 3 : WORDS - 1));
      wr_data = random_word();

      // a read of the word being written is illegal with the macros, so the read moves on
      if (wr_en && rd_en && wr_addr == rd_addr) begin
        rd_addr = rd_addr + 1'b1;
      end

      @(posedge tb_ram.clk);

      if (rd_en) begin
        expected       = model[rd_addr];
        expected_valid = written[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    tb_ram.done++;
  end

endmodule
