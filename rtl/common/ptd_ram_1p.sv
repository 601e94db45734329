module ptd_ram_1p #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 8
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef PTD_SRAM_MACROS
  localparam bit USE_MACROS = (WORDS * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
`ifdef PTD_SRAM_MACROS
    ptd_sram_1p_tiles #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_model
    logic [WIDTH-1:0] memory_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_q <= memory_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
