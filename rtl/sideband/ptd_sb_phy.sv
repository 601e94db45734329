module ptd_sb_phy
  import ptd_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    // message in and out
    input  logic    eng_phy_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  sb_msg_t eng_phy_msg,  // its crc field is recomputed
    // verilator lint_on UNUSEDSIGNAL
    output logic    phy_eng_ready,
    output logic    phy_eng_rx_valid,
    output sb_msg_t phy_eng_rx_msg,
    output logic    phy_eng_crc_error,
    // pins
    output logic    sb_tx_clk,
    output logic    sb_tx_data,
    input  logic    sb_rx_clk,
    input  logic    sb_rx_data
);

  localparam int unsigned FIELD_W = SB_MSG_W - SB_CRC_W;
  localparam int unsigned TX_COUNT_W = $clog2(SB_MSG_W * SB_CLK_DIV);
  localparam int unsigned GAP_W = $clog2(SB_GAP_CYCLES + 1);
  localparam int unsigned BIT_W = $clog2(SB_MSG_W);
  localparam int unsigned IDLE_LIMIT = 16;
  localparam int unsigned IDLE_W = $clog2(IDLE_LIMIT + 1);

  function automatic logic [SB_CRC_W-1:0] sb_crc(input logic [FIELD_W-1:0] fields);
    logic [SB_CRC_W-1:0] crc;
    logic feedback;
    crc = SB_CRC_INIT;
    for (int i = 0; i < FIELD_W; i++) begin
      feedback = crc[SB_CRC_W-1] ^ fields[i];
      crc = {crc[SB_CRC_W-2:0], 1'b0} ^ (feedback ? SB_CRC_POLY : '0);
    end
    return crc;
  endfunction

  // transmit
  logic [SB_MSG_W-1:0] tx_shift_q;
  logic [TX_COUNT_W-1:0] tx_count_q;
  logic tx_busy_q;
  logic [GAP_W-1:0] tx_gap_q;
  logic tx_start;

  assign phy_eng_ready = !tx_busy_q && tx_gap_q == '0;
  assign tx_start = eng_phy_valid && phy_eng_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_shift_q <= '0;
      tx_count_q <= '0;
      tx_busy_q  <= 1'b0;
      tx_gap_q   <= '0;
    end else if (tx_start) begin
      tx_shift_q <= {sb_crc(eng_phy_msg[FIELD_W-1:0]), eng_phy_msg[FIELD_W-1:0]};
      tx_count_q <= '0;
      tx_busy_q  <= 1'b1;
    end else if (tx_busy_q) begin
      tx_count_q <= tx_count_q + 1'b1;
      if (tx_count_q[1:0] == 2'b11) begin
        tx_shift_q <= tx_shift_q >> 1;
      end
      if (tx_count_q == '1) begin
        tx_busy_q <= 1'b0;
        tx_gap_q  <= GAP_W'(SB_GAP_CYCLES);
      end
    end else if (tx_gap_q != '0) begin
      tx_gap_q <= tx_gap_q - 1'b1;
    end
  end

  // pins come straight from flops, low while idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tx_clk  <= 1'b0;
      sb_tx_data <= 1'b0;
    end else begin
      sb_tx_clk  <= tx_busy_q && tx_count_q[1];
      sb_tx_data <= tx_busy_q && tx_shift_q[0];
    end
  end

  // receive
  logic rx_clk_sync;
  logic rx_data_sync;
  logic rx_clk_last_q;
  logic rx_rise;
  logic [SB_MSG_W-2:0] rx_shift_q;
  logic [BIT_W-1:0] rx_bit_q;
  logic [IDLE_W-1:0] rx_idle_q;
  logic rx_check_q;
  logic [SB_MSG_W-1:0] rx_word;
  logic rx_crc_ok;

  ptd_sync #(
      .WIDTH(2)
  ) u_rx_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({sb_rx_clk, sb_rx_data}),
      .sync_out({rx_clk_sync, rx_data_sync})
  );

  assign rx_rise = rx_clk_sync && !rx_clk_last_q;
  assign rx_word = {rx_data_sync, rx_shift_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_clk_last_q <= 1'b0;
      rx_shift_q <= '0;
      rx_bit_q <= '0;
      rx_idle_q <= '0;
      rx_check_q <= 1'b0;
      phy_eng_rx_msg <= '0;
    end else begin
      rx_clk_last_q <= rx_clk_sync;
      rx_check_q <= 1'b0;
      if (rx_rise) begin
        rx_shift_q <= rx_word[SB_MSG_W-1:1];
        rx_bit_q   <= rx_bit_q + 1'b1;
        rx_idle_q  <= '0;
        if (rx_bit_q == '1) begin
          phy_eng_rx_msg <= rx_word;
          rx_check_q <= 1'b1;
        end
      end else begin
        if (rx_idle_q != IDLE_W'(IDLE_LIMIT)) begin
          rx_idle_q <= rx_idle_q + 1'b1;
        end
        // a stalled message is abandoned
        if (rx_idle_q == IDLE_W'(IDLE_LIMIT - 1)) begin
          rx_bit_q <= '0;
        end
      end
    end
  end

  // crc check one cycle after the last bit
  assign rx_crc_ok = sb_crc(phy_eng_rx_msg[FIELD_W-1:0]) == phy_eng_rx_msg.crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_eng_rx_valid  <= 1'b0;
      phy_eng_crc_error <= 1'b0;
    end else begin
      phy_eng_rx_valid  <= rx_check_q && rx_crc_ok;
      phy_eng_crc_error <= rx_check_q && !rx_crc_ok;
    end
  end

endmodule
