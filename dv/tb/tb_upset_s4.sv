module tb_upset_s4 (
    input  logic [1:0]      clk,
    output logic [1:0][3:0] link_state,
    output logic [1:0]      copies_agree
);

  `include "tb_upset_top.svh"

  `TB_UPSET_STREAM(0)
  `TB_UPSET_STREAM(1)
  `TB_UPSET_STREAM(2)
  `TB_UPSET_STREAM(3)

endmodule
