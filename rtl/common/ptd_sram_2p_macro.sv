`ifdef PTD_SRAM_MACROS

// port A writes, port B reads
`define PTD_SRAM_2P_PINS \
  .A_CLK (clk), \
  .A_MEN (wr_en), \
  .A_WEN (wr_en), \
  .A_REN (1'b0), \
  .A_ADDR(wr_addr), \
  .A_DIN (wr_data), \
  .A_DLY (1'b1), \
  .A_DOUT(unused_write_dout), \
  .B_CLK (clk), \
  .B_MEN (rd_en), \
  .B_WEN (1'b0), \
  .B_REN (rd_en), \
  .B_ADDR(rd_addr), \
  .B_DIN ('0), \
  .B_DLY (1'b1), \
  .B_DOUT(rd_data)

`define PTD_SRAM_2P_PINS_BIST \
  `PTD_SRAM_2P_PINS, \
  .A_BM       ({WIDTH{1'b1}}), \
  .A_BIST_CLK (1'b0), \
  .A_BIST_EN  (1'b0), \
  .A_BIST_MEN (1'b0), \
  .A_BIST_WEN (1'b0), \
  .A_BIST_REN (1'b0), \
  .A_BIST_ADDR('0), \
  .A_BIST_DIN ('0), \
  .A_BIST_BM  ('0), \
  .B_BM       ('0), \
  .B_BIST_CLK (1'b0), \
  .B_BIST_EN  (1'b0), \
  .B_BIST_MEN (1'b0), \
  .B_BIST_WEN (1'b0), \
  .B_BIST_REN (1'b0), \
  .B_BIST_ADDR('0), \
  .B_BIST_DIN ('0), \
  .B_BIST_BM  ('0)

module ptd_sram_2p_macro #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(WORDS)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(WORDS)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] unused_write_dout;

  if (WORDS == 64 && WIDTH == 22) begin : g_64x22
    RM_IHPSG13_2P_64x22_c2 u_sram (`PTD_SRAM_2P_PINS);
  end else if (WORDS == 64 && WIDTH == 32) begin : g_64x32
    RM_IHPSG13_2P_64x32_c2 u_sram (`PTD_SRAM_2P_PINS);
  end else if (WORDS == 256 && WIDTH == 8) begin : g_256x8
    RM_IHPSG13_2P_256x8_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 16) begin : g_256x16
    RM_IHPSG13_2P_256x16_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 32) begin : g_256x32
    RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 8) begin : g_512x8
    RM_IHPSG13_2P_512x8_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 16) begin : g_512x16
    RM_IHPSG13_2P_512x16_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 32) begin : g_512x32
    RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 1024 && WIDTH == 16) begin : g_1024x16
    RM_IHPSG13_2P_1024x16_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else if (WORDS == 1024 && WIDTH == 32) begin : g_1024x32
    RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (`PTD_SRAM_2P_PINS_BIST);
  end else begin : g_unsupported
    $error("no SRAM macro of this size");
  end

endmodule

`undef PTD_SRAM_2P_PINS
`undef PTD_SRAM_2P_PINS_BIST

`endif
