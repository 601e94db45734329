module tb_fifo_env #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 1000
);

  logic                          flush;
  logic                          push;
  logic        [      WIDTH-1:0] push_data;
  logic                          full;
  logic                          pop;
  logic        [      WIDTH-1:0] pop_data;
  logic                          empty;
  logic        [$clog2(DEPTH):0] count;
  logic                          mismatch;

  logic        [      WIDTH-1:0] model       [$];
  int unsigned                   push_weight;
  int unsigned                   pop_weight;
  int unsigned                   full_cycles;
  int unsigned                   flushes;

  ptd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (tb_fifo.clk),
      .rst_n    ({4{tb_fifo.rst_n}}),
      .flush    (flush),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count),
      .mismatch (mismatch)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  task automatic fail(input string text);
    tb_fifo.errors++;
    if (tb_fifo.errors <= 10) $error("depth %0d: %s", DEPTH, text);
  endtask

  initial begin
    flush = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    wait (tb_fifo.rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases that lean toward full, toward empty, or balanced
      if (cycle % 500 == 0) begin
        push_weight = $urandom_range(10, 90);
        pop_weight  = $urandom_range(10, 90);
      end

      @(negedge tb_fifo.clk);

      // flags against the model
      tb_fifo.checks++;
      if (count != ($clog2(DEPTH) + 1)'(model.size())) begin
        fail($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (empty != (model.size() == 0)) fail("empty flag");
      if (full != (model.size() == DEPTH)) fail("full flag");
      if (mismatch !== 1'b0) fail("mismatch without an upset");
      if (model.size() != 0 && pop_data !== model[0]) begin
        fail($sformatf("head %0h, model %0h", pop_data, model[0]));
      end

      // legal stimulus only, the checker covers the rest
      flush     = ($urandom_range(199) == 0);
      push      = !full && ($urandom_range(99) < push_weight);
      pop       = !empty && ($urandom_range(99) < pop_weight);
      push_data = random_word();

      @(posedge tb_fifo.clk);
      if (full) full_cycles++;
      if (flush) begin
        flushes++;
        model.delete();
      end else begin
        if (pop) void'(model.pop_front());
        if (push) model.push_back(push_data);
      end
    end

    if (full_cycles == 0 || flushes == 0) fail("never full or never flushed");
    tb_fifo.done++;
  end

endmodule
