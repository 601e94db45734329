`ifdef PTD_SRAM_MACROS

`define PTD_SRAM_1P_PINS \
  .A_CLK (clk), \
  .A_MEN (en), \
  .A_WEN (we), \
  .A_REN (!we), \
  .A_ADDR(addr), \
  .A_DIN (wdata), \
  .A_DLY (1'b1), \
  .A_DOUT(rdata)

`define PTD_SRAM_1P_PINS_BIST \
  `PTD_SRAM_1P_PINS, \
  .A_BM       ({WIDTH{1'b1}}), \
  .A_BIST_CLK (1'b0), \
  .A_BIST_EN  (1'b0), \
  .A_BIST_MEN (1'b0), \
  .A_BIST_WEN (1'b0), \
  .A_BIST_REN (1'b0), \
  .A_BIST_ADDR('0), \
  .A_BIST_DIN ('0), \
  .A_BIST_BM  ('0)

module ptd_sram_1p_macro #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  if (WORDS == 64 && WIDTH == 64) begin : g_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 8) begin : g_256x8
    RM_IHPSG13_1P_256x8_c3_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 16) begin : g_256x16
    RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 32) begin : g_256x32
    RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 48) begin : g_256x48
    RM_IHPSG13_1P_256x48_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 256 && WIDTH == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 8) begin : g_512x8
    RM_IHPSG13_1P_512x8_c3_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 16) begin : g_512x16
    RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 32) begin : g_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 512 && WIDTH == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 1024 && WIDTH == 8) begin : g_1024x8
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 1024 && WIDTH == 16) begin : g_1024x16
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 1024 && WIDTH == 32) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else if (WORDS == 1024 && WIDTH == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (`PTD_SRAM_1P_PINS_BIST);
  end else begin : g_unsupported
    $error("no SRAM macro of this size");
  end

endmodule

`undef PTD_SRAM_1P_PINS
`undef PTD_SRAM_1P_PINS_BIST

`endif
