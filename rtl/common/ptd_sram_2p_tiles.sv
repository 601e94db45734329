`ifdef PTD_SRAM_MACROS

module ptd_sram_2p_tiles #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 432
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(WORDS)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(WORDS)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // macro shape
  localparam int unsigned MACRO_WORDS = (WORDS <= 64) ? 64 : (WORDS <= 256) ? 256 :
      (WORDS <= 512) ? 512 : 1024;
  localparam int unsigned MAIN_W = 32;
  localparam int unsigned FULL_COLS = WIDTH / MAIN_W;
  localparam int unsigned REST_W = WIDTH % MAIN_W;
  localparam int unsigned REST_MACRO_W = (REST_W == 0) ? 0 :
      (MACRO_WORDS == 64) ? ((REST_W <= 22) ? 22 : 32) :
      (REST_W <= 8 && MACRO_WORDS != 1024) ? 8 : (REST_W <= 16) ? 16 : 32;
  localparam int unsigned COLS = FULL_COLS + ((REST_W != 0) ? 1 : 0);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned PAD_W = FULL_COLS * MAIN_W + REST_MACRO_W;

  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;

  logic [WIDE_ADDR_W-1:0]            wide_wr_addr;
  logic [WIDE_ADDR_W-1:0]            wide_rd_addr;
  logic [      ROW_W-1:0]            wr_row;
  logic [      ROW_W-1:0]            rd_row;
  logic [      ROW_W-1:0]            read_row_q;
  logic [      PAD_W-1:0]            pad_wr_data;
  logic [       ROWS-1:0][PAD_W-1:0] row_rd_data;

  assign wide_wr_addr = WIDE_ADDR_W'(wr_addr);
  assign wide_rd_addr = WIDE_ADDR_W'(rd_addr);
  assign wr_row       = (ROWS > 1) ? wide_wr_addr[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
  assign rd_row       = (ROWS > 1) ? wide_rd_addr[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
  assign pad_wr_data  = PAD_W'(wr_data);

  // row of the last read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_row_q <= rd_row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_wr_en;
    logic row_rd_en;

    assign row_wr_en = wr_en && (wr_row == ROW_W'(r));
    assign row_rd_en = rd_en && (rd_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      localparam int unsigned COL_W = (c < FULL_COLS) ? MAIN_W : REST_MACRO_W;

      ptd_sram_2p_macro #(
          .WORDS(MACRO_WORDS),
          .WIDTH(COL_W)
      ) u_macro (
          .clk    (clk),
          .wr_en  (row_wr_en),
          .wr_addr(wide_wr_addr[MACRO_ADDR_W-1:0]),
          .wr_data(pad_wr_data[c*MAIN_W+:COL_W]),
          .rd_en  (row_rd_en),
          .rd_addr(wide_rd_addr[MACRO_ADDR_W-1:0]),
          .rd_data(row_rd_data[r][c*MAIN_W+:COL_W])
      );
    end
  end

  assign rd_data = row_rd_data[read_row_q][WIDTH-1:0];

endmodule

`endif
