module ptd_ram_2p #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 8
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(WORDS)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(WORDS)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

`ifdef PTD_SRAM_MACROS
  localparam bit USE_MACROS = (WORDS * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
`ifdef PTD_SRAM_MACROS
    ptd_sram_2p_tiles #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_model
    logic [WIDTH-1:0] memory_q  [WORDS];
    logic [WIDTH-1:0] rd_data_q;

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data_q <= memory_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end

endmodule
