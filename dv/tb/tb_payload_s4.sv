module tb_payload_s4;
  localparam int Streams = 4;
  localparam bit HasAxi = 1'b0;

  `include "tb_payload_top.svh"

  `TB_PAYLOAD_STREAM(0)
  `TB_PAYLOAD_STREAM(1)
  `TB_PAYLOAD_STREAM(2)
  `TB_PAYLOAD_STREAM(3)

  // the test of both sides of an AXI4 bridge has nothing to pair in this build
  localparam int PairSubordinate = 0;
  localparam int PairManager = 1;
  localparam int PairCalibrate = 2;

  task automatic pair(input int die, input int bridge, input int unsigned draw, output bit ok,
                      output bit aligned, output string text);
    ok = 1'b0;
    aligned = 1'b0;
    text = "this build has no AXI4 bridge";
  endtask

endmodule

bind tb_top_s4 tb_payload_s4 u_payload ();
