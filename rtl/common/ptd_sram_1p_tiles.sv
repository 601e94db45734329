`ifdef PTD_SRAM_MACROS

module ptd_sram_1p_tiles #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned WIDTH = 72
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // macro shape
  localparam int unsigned MACRO_WORDS = (WORDS <= 64) ? 64 : (WORDS <= 256) ? 256 :
      (WORDS <= 512) ? 512 : 1024;
  localparam int unsigned MAIN_W = 64;
  localparam int unsigned FULL_COLS = WIDTH / MAIN_W;
  localparam int unsigned REST_W = WIDTH % MAIN_W;
  localparam int unsigned REST_MACRO_W = (REST_W == 0) ? 0 : (MACRO_WORDS == 64) ? 64 :
      (REST_W <= 8) ? 8 : (REST_W <= 16) ? 16 : (REST_W <= 32) ? 32 :
      (REST_W <= 48 && MACRO_WORDS == 256) ? 48 : 64;
  localparam int unsigned COLS = FULL_COLS + ((REST_W != 0) ? 1 : 0);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned PAD_W = FULL_COLS * MAIN_W + REST_MACRO_W;

  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;

  logic [ WIDE_ADDR_W-1:0]            wide_addr;
  logic [MACRO_ADDR_W-1:0]            macro_addr;
  logic [       ROW_W-1:0]            row;
  logic [       ROW_W-1:0]            read_row_q;
  logic [       PAD_W-1:0]            pad_wdata;
  logic [        ROWS-1:0][PAD_W-1:0] row_rdata;

  assign wide_addr  = WIDE_ADDR_W'(addr);
  assign macro_addr = wide_addr[MACRO_ADDR_W-1:0];
  assign row        = (ROWS > 1) ? wide_addr[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
  assign pad_wdata  = PAD_W'(wdata);

  // row of the last read
  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_row_q <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_en;

    assign row_en = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      localparam int unsigned COL_W = (c < FULL_COLS) ? MAIN_W : REST_MACRO_W;

      ptd_sram_1p_macro #(
          .WORDS(MACRO_WORDS),
          .WIDTH(COL_W)
      ) u_macro (
          .clk  (clk),
          .en   (row_en),
          .we   (we),
          .addr (macro_addr),
          .wdata(pad_wdata[c*MAIN_W+:COL_W]),
          .rdata(row_rdata[r][c*MAIN_W+:COL_W])
      );
    end
  end

  assign rdata = row_rdata[read_row_q][WIDTH-1:0];

endmodule

`endif
