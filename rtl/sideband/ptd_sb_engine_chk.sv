module ptd_sb_engine_chk
  import ptd_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    sb_tx_clk,
    input logic    sb_tx_data,
    input logic    eng_phy_valid,
    input logic    phy_eng_ready,
    input logic    ans_overflow,
    input logic    sb_lf_rx_valid,
    input sb_msg_t sb_lf_rx_msg,
    input logic    sb_lf_crc_error
);

  localparam int unsigned GAP_COUNT_W = $clog2(SB_GAP_CYCLES + 1);

  localparam int unsigned FIELD_W = SB_MSG_W - SB_CRC_W;

  logic [GAP_COUNT_W-1:0] low_count_q;
  logic [5:0] bit_count_q;

  function automatic logic [SB_CRC_W-1:0] msg_crc(input sb_msg_t msg);
    logic [SB_CRC_W-1:0] crc;
    logic [ FIELD_W-1:0] fields;
    fields = msg[FIELD_W-1:0];
    crc = SB_CRC_INIT;
    for (int i = 0; i < FIELD_W; i++) begin
      crc = {crc[SB_CRC_W-2:0], 1'b0} ^ ((crc[SB_CRC_W-1] ^ fields[i]) ? SB_CRC_POLY : '0);
    end
    return crc;
  endfunction

  // sideband clock shape
  a_clk_high_two :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sb_tx_clk
  ) |=> sb_tx_clk ##1 !sb_tx_clk)
  else $error("ptd_sb_engine: sideband clock high for other than two cycles");

  a_clk_low_two :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(sb_tx_clk) |=> !sb_tx_clk)
  else $error("ptd_sb_engine: sideband clock low for one cycle");

  a_data_while_low :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(sb_tx_data) |-> !sb_tx_clk)
  else $error("ptd_sb_engine: sideband data changed while the clock was high");

  a_idle_data_low :
  assert property (@(posedge clk) disable iff (!rst_n) !sb_tx_clk && sb_tx_data |-> ##[1:2] sb_tx_clk)
  else $error("ptd_sb_engine: sideband data high while idle");

  // gap between messages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count_q <= GAP_COUNT_W'(SB_GAP_CYCLES);
      bit_count_q <= '0;
    end else begin
      if (sb_tx_clk) begin
        low_count_q <= '0;
      end else if (low_count_q != GAP_COUNT_W'(SB_GAP_CYCLES)) begin
        low_count_q <= low_count_q + 1'b1;
      end
      if ($rose(sb_tx_clk)) begin
        bit_count_q <= bit_count_q + 1'b1;
      end
    end
  end

  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sb_tx_clk
  ) && bit_count_q == '0 |-> low_count_q == GAP_COUNT_W'(SB_GAP_CYCLES))
  else $error("ptd_sb_engine: message started less than %0d cycles after the last", SB_GAP_CYCLES);

  // queue and handshake
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !ans_overflow)
  else $error("ptd_sb_engine: answer dropped, queue full");

  a_send_request :
  assert property (@(posedge clk) disable iff (!rst_n) eng_phy_valid && phy_eng_ready |-> ##4 $rose(
      sb_tx_clk
  ))
  else $error("ptd_sb_engine: accepted message not sent");

  // receive strobes
  a_rx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(sb_lf_rx_valid && sb_lf_crc_error))
  else $error("ptd_sb_engine: message both good and bad");

  a_rx_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb_lf_rx_valid |=> !sb_lf_rx_valid)
  else $error("ptd_sb_engine: receive strobe longer than a cycle");

  // a strobed message holds a good crc in the cycle the state machine copies take it
  a_rx_crc :
  assert property (@(posedge clk) disable iff (!rst_n) sb_lf_rx_valid |-> msg_crc(
      sb_lf_rx_msg
  ) == sb_lf_rx_msg.crc)
  else $error("ptd_sb_engine: received message strobed with a bad crc");

  a_crc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb_lf_crc_error |=> !sb_lf_crc_error)
  else $error("ptd_sb_engine: crc error strobe longer than a cycle");

endmodule

bind ptd_sb_engine ptd_sb_engine_chk u_sb_engine_chk (
    .clk            (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n          (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .sb_tx_clk      (sb_tx_clk),
    .sb_tx_data     (sb_tx_data),
    .eng_phy_valid  (eng_phy_valid),
    .phy_eng_ready  (phy_eng_ready),
    .ans_overflow   (ans_overflow),
    .sb_lf_rx_valid (sb_lf_rx_valid),
    .sb_lf_rx_msg   (sb_lf_rx_msg),
    .sb_lf_crc_error(sb_lf_crc_error)
);
