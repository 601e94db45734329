module link_sb_wire #(
    parameter int unsigned DELAY     = 3,
    parameter int unsigned EXTRA_MAX = 256
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        pin_clk,
    input  logic        pin_data,
    input  int          corrupt_msg,
    input  int          corrupt_request,
    input  int          corrupt_answer,
    input  int unsigned corrupt_bit,
    // cycles added to DELAY, changed only while the wire is idle
    input  int unsigned extra_delay,
    output logic        wire_clk,
    output logic        wire_data,
    output int          msg_count,
    output int          flips
);

  logic [DELAY-1:0][1:0] delay_q = '0;
  logic [EXTRA_MAX-1:0][1:0] extra_q = '0;
  int unsigned rises = 0;
  int unsigned low = 100;
  logic [4:0] head = '0;
  logic head_match = 1'b0;

  initial begin
    msg_count = 0;
    flips = 0;
  end

  // bit k is on the wire from the low phase before rise k+1 to the end of its high phase
  always @(posedge clk) begin
    logic flip;
    flip = 1'b0;
    if (rst_n) begin
      if (pin_clk) begin
        if (low >= 8) begin
          msg_count = msg_count + 1;
          rises = 0;
          head_match = 1'b0;
        end
        if (low != 0) begin
          rises = rises + 1;
          if (rises <= 5) head[rises-1] = pin_data;
          // the type and answer bits are known from bit 4 on, so corrupt_bit must be above 4
          if (rises == 5) begin
            head_match = (corrupt_request >= 0 && !head[4] && head[3:0] == 4'(corrupt_request)) ||
                (corrupt_answer >= 0 && head[4] && head[3:0] == 4'(corrupt_answer));
          end
        end
        low = 0;
      end else begin
        low = low + 1;
      end
      flip = (msg_count == corrupt_msg || head_match) && low < 8 &&
          ((!pin_clk && rises == corrupt_bit) || (pin_clk && rises == corrupt_bit + 1));
      if (flip && !pin_clk && low == 1) flips = flips + 1;
    end
    delay_q <= {delay_q[DELAY-2:0], {pin_clk, pin_data ^ flip}};
    extra_q <= {extra_q[EXTRA_MAX-2:0], delay_q[DELAY-1]};
  end

  assign {wire_clk, wire_data} = (extra_delay == 0) ? delay_q[DELAY-1] : extra_q[extra_delay-1];

endmodule
