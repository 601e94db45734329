module ptd_tmr_reg #(
    parameter int unsigned             WIDTH = 1,
    parameter logic        [WIDTH-1:0] RESET = '0
) (
    input  logic                           clk,
    input  ptd_pkg::rst_tree_t             rst_n,
    input  logic                           en,
    input  logic               [WIDTH-1:0] d,
    output logic               [WIDTH-1:0] q,
    output logic               [      2:0] mismatch
);

  (* keep = "true" *)logic [WIDTH-1:0] copy0_q;
  (* keep = "true" *)logic [WIDTH-1:0] copy1_q;
  (* keep = "true" *)logic [WIDTH-1:0] copy2_q;
  logic [WIDTH-1:0] load_value;
  logic             copy0_rst_n;
  logic             copy1_rst_n;
  logic             copy2_rst_n;

  ptd_tmr_voter #(
      .WIDTH(WIDTH)
  ) u_voter (
      .copy0   (copy0_q),
      .copy1   (copy1_q),
      .copy2   (copy2_q),
      .voted   (q),
      .mismatch(mismatch)
  );

  // every copy reloads the vote, so an upset lasts one cycle
  assign load_value  = en ? d : q;

  // each copy on its own reset tree
  assign copy0_rst_n = rst_n.copy_n[0];
  assign copy1_rst_n = rst_n.copy_n[1];
  assign copy2_rst_n = rst_n.copy_n[2];

  always_ff @(posedge clk or negedge copy0_rst_n) begin
    if (!copy0_rst_n) begin
      copy0_q <= RESET;
    end else begin
      copy0_q <= load_value;
    end
  end

  always_ff @(posedge clk or negedge copy1_rst_n) begin
    if (!copy1_rst_n) begin
      copy1_q <= RESET;
    end else begin
      copy1_q <= load_value;
    end
  end

  always_ff @(posedge clk or negedge copy2_rst_n) begin
    if (!copy2_rst_n) begin
      copy2_q <= RESET;
    end else begin
      copy2_q <= load_value;
    end
  end

endmodule
