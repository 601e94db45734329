module ptd_axi_sub_queue #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned WIDTH = 2 * ptd_pkg::CODE_W
) (
    input  logic                                 clk,
    input  ptd_pkg::rst_tree_t                   rst_n,
    // write side
    input  logic                                 push,
    input  logic               [$clog2(WORDS):0] push_ptr,
    input  logic               [      WIDTH-1:0] push_code,
    // head
    input  logic                                 head_move,
    input  logic               [$clog2(WORDS):0] head_ptr_next,
    output logic               [      WIDTH-1:0] head_code,
    output logic               [            2:0] reg_mismatch
);

  localparam int unsigned IDX_W = $clog2(WORDS);

  logic rd_en, capture, bypass_en, bypass_q;
  logic [WIDTH-1:0] ram_code, bypass_code_q;

  // The head is read one cycle ahead, from the pointer it has after this cycle. A word written
  // where the head will be is kept in the bypass register, because the ram returns the old word.
  assign rd_en = head_move && head_ptr_next != push_ptr;
  assign capture = push && head_ptr_next == push_ptr;
  assign bypass_en = rd_en || capture;

  ptd_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(push_ptr[IDX_W-1:0]),
      .wr_data(push_code),
      .rd_en  (rd_en),
      .rd_addr(head_ptr_next[IDX_W-1:0]),
      .rd_data(ram_code)
  );

  ptd_tmr_reg u_bypass (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (bypass_en),
      .d       (capture),
      .q       (bypass_q),
      .mismatch(reg_mismatch)
  );

  always_ff @(posedge clk) begin
    if (capture) bypass_code_q <= push_code;
  end

  assign head_code = bypass_q ? bypass_code_q : ram_code;

endmodule
