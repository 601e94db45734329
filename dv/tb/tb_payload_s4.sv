module tb_payload_s4;
  localparam int Streams = 4;
  localparam bit HasAxi = 1'b0;

  `include "tb_payload_top.svh"

  `TB_PAYLOAD_STREAM(0)
  `TB_PAYLOAD_STREAM(1)
  `TB_PAYLOAD_STREAM(2)
  `TB_PAYLOAD_STREAM(3)

endmodule

bind tb_top_s4 tb_payload_s4 u_payload ();
