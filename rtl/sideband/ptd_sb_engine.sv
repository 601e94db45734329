module ptd_sb_engine
  import ptd_pkg::*;
#(
    parameter int unsigned REPEAT_CYCLES = SB_REPEAT_CYCLES
) (
    input  logic    clk,
    input  ptd_pkg::rst_tree_t    rst_n,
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
    output logic    sb_reg_mismatch
);

  localparam int unsigned FIELD_W = SB_MSG_W - SB_CRC_W;
  localparam int unsigned REPEAT_W = $clog2(REPEAT_CYCLES + 1);
  localparam int unsigned ANS_DEPTH = 2;

  logic eng_phy_valid;
  sb_msg_t eng_phy_msg;
  logic phy_eng_ready;
  logic phy_eng_mismatch;

  // answer queue, voted because the phy computes the crc from it
  typedef struct packed {
    logic [ANS_DEPTH-1:0]    valid;
    sb_msg_t [ANS_DEPTH-1:0] msg;
  } ans_queue_t;

  ans_queue_t ans_q;
  ans_queue_t ans_d;
  logic [2:0] ans_mismatch;
  logic ans_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic ans_overflow;  // watched by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  // request repeat
  typedef struct packed {
    logic [REPEAT_W-1:0] repeat_count;
    logic [FIELD_W-1:0]  last_req;
  } req_state_t;

  req_state_t req_q;
  req_state_t req_d;
  logic [2:0] req_mismatch;
  logic req_changed;
  logic req_due;
  logic req_send;

  assign ans_pop = phy_eng_ready && ans_q.valid[0];
  assign req_changed = lf_sb_req_msg[FIELD_W-1:0] != req_q.last_req;
  assign req_due = lf_sb_req_valid && (req_q.repeat_count == '0 || req_changed);
  assign req_send = phy_eng_ready && !ans_q.valid[0] && req_due;

  always_comb begin
    ans_d = ans_q;
    ans_overflow = 1'b0;
    if (ans_pop) begin
      ans_d.valid  = {1'b0, ans_q.valid[1]};
      ans_d.msg[0] = ans_q.msg[1];
    end
    if (lf_sb_ans_valid) begin
      if (!ans_d.valid[0]) begin
        ans_d.valid[0] = 1'b1;
        ans_d.msg[0]   = lf_sb_ans_msg;
      end else if (!ans_d.valid[1]) begin
        ans_d.valid[1] = 1'b1;
        ans_d.msg[1]   = lf_sb_ans_msg;
      end else begin
        ans_overflow = 1'b1;
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(ans_queue_t))
  ) u_answers (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ans_d),
      .q       (ans_q),
      .mismatch(ans_mismatch)
  );

  // the repeat period runs from the start of each send
  always_comb begin
    req_d = req_q;
    if (!lf_sb_req_valid) begin
      req_d.repeat_count = '0;
    end else if (req_send) begin
      req_d.repeat_count = REPEAT_W'(REPEAT_CYCLES - 1);
      req_d.last_req = lf_sb_req_msg[FIELD_W-1:0];
    end else if (req_q.repeat_count != '0) begin
      req_d.repeat_count = req_q.repeat_count - 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(req_state_t))
  ) u_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (req_d),
      .q       (req_q),
      .mismatch(req_mismatch)
  );

  // answers before requests
  assign eng_phy_valid = ans_q.valid[0] || req_due;
  assign eng_phy_msg   = ans_q.valid[0] ? ans_q.msg[0] : lf_sb_req_msg;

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
      .sb_rx_data       (sb_rx_data),
      .phy_eng_mismatch (phy_eng_mismatch)
  );

  assign sb_reg_mismatch = (|ans_mismatch) || (|req_mismatch) || phy_eng_mismatch;

endmodule
