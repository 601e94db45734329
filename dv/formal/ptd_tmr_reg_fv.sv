module ptd_tmr_reg_fv
  import ptd_formal_pkg::*;
#(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             en,
    input logic [WIDTH-1:0] d
);

  localparam logic [WIDTH-1:0] RESET = WIDTH'(4'hA);

  reset_t             dut_rst_n;
  logic               started_q = 1'b0;
  logic   [WIDTH-1:0] clean_q;
  logic   [WIDTH-1:0] upset_q;
  logic   [      2:0] clean_mismatch;
  logic   [      2:0] upset_mismatch;

  assign dut_rst_n = reset_of(rst_n);

  // both instances start from reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // one copy of u_upset is cut free by the proof script
  ptd_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_clean (
      .clk     (clk),
      .rst_n   (dut_rst_n),
      .en      (en),
      .d       (d),
      .q       (clean_q),
      .mismatch(clean_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_upset (
      .clk     (clk),
      .rst_n   (dut_rst_n),
      .en      (en),
      .d       (d),
      .q       (upset_q),
      .mismatch(upset_mismatch)
  );

  // voted output
  always_comb begin
    if (started_q) begin
      a_voted_equal : assert (upset_q == clean_q);
      a_clean_agree : assert (clean_mismatch == '0);
    end
  end

  // the free copy disagrees while the vote loads new data
  always_comb begin
    if (started_q && rst_n) begin
      c_upset_seen : cover (upset_mismatch != '0);
      c_load : cover (en && (d != clean_q) && (upset_mismatch != '0));
    end
  end

endmodule
