module ptd_sb_engine
  import ptd_pkg::*;
#(
    parameter int unsigned REPEAT_CYCLES = SB_REPEAT_CYCLES
) (
    input  logic    clk,
    input  logic    rst_n,
    // pins, rx pins are asynchronous
    output logic    sb_tx_clk,
    output logic    sb_tx_data,
    input  logic    sb_rx_clk,
    input  logic    sb_rx_data,
    // link state machine side: the designer's ports
    input  logic    lf_sb_req_valid,
    input  sb_msg_t lf_sb_req_msg,
    input  logic    lf_sb_ans_valid,
    input  sb_msg_t lf_sb_ans_msg,
    output logic    sb_lf_rx_valid,
    output sb_msg_t sb_lf_rx_msg,
    output logic    sb_lf_crc_error,
    output logic sb_reg_mismatch
);

  localparam int unsigned FIELD_W = SB_MSG_W - SB_CRC_W;
  localparam int unsigned REPEAT_W = $clog2(REPEAT_CYCLES + 1);
  localparam int unsigned ANS_DEPTH = 2;

  logic eng_phy_valid;
  sb_msg_t eng_phy_msg;
  logic phy_eng_ready;

  // answer queue
  logic [ANS_DEPTH-1:0] ans_valid_q;
  sb_msg_t [ANS_DEPTH-1:0] ans_msg_q;
  logic [ANS_DEPTH-1:0] ans_valid_next;
  sb_msg_t [ANS_DEPTH-1:0] ans_msg_next;
  logic ans_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic ans_overflow;  // watched by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  // request repeat
  logic [REPEAT_W-1:0] repeat_q;
  logic [FIELD_W-1:0] last_req_q;
  logic req_changed;
  logic req_due;
  logic req_send;

  assign ans_pop = phy_eng_ready && ans_valid_q[0];
  assign req_changed = lf_sb_req_msg[FIELD_W-1:0] != last_req_q;
  assign req_due = lf_sb_req_valid && (repeat_q == '0 || req_changed);
  assign req_send = phy_eng_ready && !ans_valid_q[0] && req_due;

  always_comb begin
    ans_valid_next = ans_valid_q;
    ans_msg_next   = ans_msg_q;
    ans_overflow   = 1'b0;
    if (ans_pop) begin
      ans_valid_next  = {1'b0, ans_valid_q[1]};
      ans_msg_next[0] = ans_msg_q[1];
    end
    if (lf_sb_ans_valid) begin
      if (!ans_valid_next[0]) begin
        ans_valid_next[0] = 1'b1;
        ans_msg_next[0]   = lf_sb_ans_msg;
      end else if (!ans_valid_next[1]) begin
        ans_valid_next[1] = 1'b1;
        ans_msg_next[1]   = lf_sb_ans_msg;
      end else begin
        ans_overflow = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_valid_q <= '0;
      ans_msg_q   <= '0;
    end else begin
      ans_valid_q <= ans_valid_next;
      ans_msg_q   <= ans_msg_next;
    end
  end

  // the repeat period runs from the start of each send
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repeat_q   <= '0;
      last_req_q <= '0;
    end else if (!lf_sb_req_valid) begin
      repeat_q <= '0;
    end else if (req_send) begin
      repeat_q   <= REPEAT_W'(REPEAT_CYCLES - 1);
      last_req_q <= lf_sb_req_msg[FIELD_W-1:0];
    end else if (repeat_q != '0) begin
      repeat_q <= repeat_q - 1'b1;
    end
  end

  // answers before requests
  assign eng_phy_valid = ans_valid_q[0] || req_due;
  assign eng_phy_msg   = ans_valid_q[0] ? ans_msg_q[0] : lf_sb_req_msg;

  ptd_sb_phy u_phy (
      .clk              (clk),
      .rst_n            (rst_n),
      .eng_phy_valid    (eng_phy_valid),
      .eng_phy_msg      (eng_phy_msg),
      .phy_eng_ready    (phy_eng_ready),
      .phy_eng_rx_valid (sb_lf_rx_valid),
      .phy_eng_rx_msg   (sb_lf_rx_msg),
      .phy_eng_crc_error(sb_lf_crc_error),
      .sb_tx_clk        (sb_tx_clk),
      .sb_tx_data       (sb_tx_data),
      .sb_rx_clk        (sb_rx_clk),
      .sb_rx_data       (sb_rx_data)
  );

  assign sb_reg_mismatch = 1'b0;

endmodule
