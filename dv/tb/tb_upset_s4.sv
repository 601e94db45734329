module tb_upset_s4;
  localparam int Streams = 4;
  localparam bit HasAxi = 1'b0;

  `include "tb_upset_top.svh"

  `TB_UPSET_STREAM(0)
  `TB_UPSET_STREAM(1)
  `TB_UPSET_STREAM(2)
  `TB_UPSET_STREAM(3)

endmodule

bind tb_top_s4 tb_upset_s4 u_upset ();
