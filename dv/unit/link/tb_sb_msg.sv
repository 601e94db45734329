module tb_sb_msg;
  import ptd_pkg::*;

  localparam int unsigned FIELD_W = SB_MSG_W - SB_CRC_W;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned MODES = 3;
  localparam int unsigned SPACING = 400;

  // die b runs at the same rate with another phase
  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk_a = !clk_a;
  initial begin
    #3;
    forever #5 clk_b = !clk_b;
  end

  // die a sends answers, die b receives them
  logic a_ans_valid = 1'b0;
  sb_msg_t a_ans_msg = '0;
  logic a_sb_clk, a_sb_data, b_sb_clk, b_sb_data;
  logic a_rx_valid, a_crc_error, a_mismatch;
  sb_msg_t a_rx_msg;
  logic b_rx_valid, b_crc_error, b_mismatch;
  sb_msg_t b_rx_msg;

  ptd_sb_engine u_sb_a (
      .clk            (clk_a),
      .rst_n          ({4{rst_n}}),
      .sb_tx_clk      (a_sb_clk),
      .sb_tx_data     (a_sb_data),
      .sb_rx_clk      (b_sb_clk),
      .sb_rx_data     (b_sb_data),
      .lf_sb_req_valid(1'b0),
      .lf_sb_req_msg  ('0),
      .lf_sb_ans_valid(a_ans_valid),
      .lf_sb_ans_msg  (a_ans_msg),
      .sb_lf_rx_valid (a_rx_valid),
      .sb_lf_rx_msg   (a_rx_msg),
      .sb_lf_crc_error(a_crc_error),
      .sb_reg_mismatch(a_mismatch)
  );

  ptd_sb_engine u_sb_b (
      .clk            (clk_b),
      .rst_n          ({4{rst_n}}),
      .sb_tx_clk      (b_sb_clk),
      .sb_tx_data     (b_sb_data),
      .sb_rx_clk      (a_sb_clk),
      .sb_rx_data     (a_sb_data),
      .lf_sb_req_valid(1'b0),
      .lf_sb_req_msg  ('0),
      .lf_sb_ans_valid(1'b0),
      .lf_sb_ans_msg  ('0),
      .sb_lf_rx_valid (b_rx_valid),
      .sb_lf_rx_msg   (b_rx_msg),
      .sb_lf_crc_error(b_crc_error),
      .sb_reg_mismatch(b_mismatch)
  );

  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("Error: check failed: %s", what);
    end
  endtask

  // messages on the wire against what die b delivers
  logic [SB_MSG_W-1:0] wire_word;
  int unsigned bits, sent, bad_crc, delivered, dropped, corrupt;

  link_sb_monitor u_monitor (
      .enable      (1'b1),
      .tx_clk      (clk_a),
      .tx_rst_n    (rst_n),
      .pin_clk     (a_sb_clk),
      .pin_data    (a_sb_data),
      .rx_clk      (clk_b),
      .rx_rst_n    (rst_n),
      .rx_valid    (b_rx_valid),
      .rx_msg      (b_rx_msg),
      .rx_crc_error(b_crc_error),
      .last_sent   (wire_word),
      .bits        (bits),
      .sent        (sent),
      .bad_crc_sent(bad_crc),
      .delivered   (delivered),
      .dropped     (dropped),
      .corrupt     (corrupt)
  );

  // flip one bit of the received message register of die b
  // Mode 1 flips it in the cycle of the crc check, mode 2 in the cycle after it, which is the cycle
  // of the valid strobe. Mode 0 leaves it alone.
  sb_msg_t flip_value;

  task automatic flip_received(input int unsigned bit_index);
    flip_value = u_sb_b.u_phy.phy_eng_rx_msg;
    flip_value[bit_index] = !flip_value[bit_index];
    force u_sb_b.u_phy.phy_eng_rx_msg = flip_value;
    #1 release u_sb_b.u_phy.phy_eng_rx_msg;
  endtask

  task automatic send_and_flip(input int unsigned mode, input int unsigned bit_index);
    logic [SB_MSG_W-1:0] word;
    int unsigned cycles;
    int unsigned sent_before;
    // the engine fills in the crc field
    word = {SB_CRC_W'(0), {$urandom(), $urandom()} & {FIELD_W{1'b1}}};
    sent_before = sent;
    @(negedge clk_a);
    a_ans_msg   = sb_msg_t'(word);
    a_ans_valid = 1'b1;
    @(negedge clk_a);
    a_ans_valid = 1'b0;

    // the check cycle of die b
    cycles = 0;
    do begin
      @(negedge clk_b);
      cycles++;
    end while (!u_sb_b.u_phy.rx_q.check && cycles < SPACING);
    check(cycles < SPACING, "die b checks the message");
    check(sent == sent_before + 1 && wire_word[FIELD_W-1:0] == word[FIELD_W-1:0],
          "die a sends the given message");
    if (mode == 1) flip_received(bit_index);
    @(negedge clk_b);
    if (mode == 2) flip_received(bit_index);
    repeat (SPACING) @(negedge clk_a);
  endtask

  initial begin
    int unsigned seed;
    int unsigned flips[MODES];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    flips = '{default: 0};
    repeat (5) @(negedge clk_a);
    rst_n = 1'b1;
    repeat (50) @(negedge clk_a);

    for (int round = 0; round < ROUNDS; round++) begin
      for (int unsigned mode = 0; mode < MODES; mode++) begin
        send_and_flip(mode, $urandom_range(FIELD_W - 1));
        flips[mode]++;
      end
    end

    $display("sb_msg: sent %0d delivered %0d dropped %0d corrupt %0d", sent, delivered, dropped,
             corrupt);
    check(sent == ROUNDS * MODES && bad_crc == 0, "every message sent once with its own crc");
    check(sent == delivered + dropped, "every message reached die b");
    check(dropped == flips[1], "a flip in the check cycle drops the message as a crc error");
    check(corrupt == 0, "a flip after the check is never delivered as a good message");
    check(delivered == flips[0] + flips[2], "every other message delivered as sent");
    check(!a_rx_valid && !a_crc_error, "die a receives nothing");

    if (errors == 0 && checks > 20) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("%0d checks, %0d errors", checks, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (20000) @(posedge clk_a);
    $display("Error: cycle limit reached");
    $display("TEST FAILED");
    $finish;
  end

endmodule
