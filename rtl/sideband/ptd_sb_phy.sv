module ptd_sb_phy
  import ptd_pkg::*;
(
    input  logic    clk,
    input  ptd_pkg::rst_tree_t    rst_n,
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
    input  logic    sb_rx_data,
    output logic    phy_eng_mismatch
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
  typedef struct packed {
    logic [TX_COUNT_W-1:0] count;
    logic                  busy;
    logic [GAP_W-1:0]      gap;
    logic                  pin_clk;
    logic                  pin_data;
  } tx_state_t;

  tx_state_t tx_q;
  tx_state_t tx_d;
  logic [2:0] tx_mismatch;
  logic [SB_MSG_W-1:0] tx_shift_q;
  logic tx_start;
  logic tx_shift;

  assign phy_eng_ready = !tx_q.busy && tx_q.gap == '0;
  assign tx_start = eng_phy_valid && phy_eng_ready;
  assign tx_shift = tx_q.busy && tx_q.count[1:0] == 2'b11;

  always_comb begin
    tx_d = tx_q;
    tx_d.pin_clk = tx_q.busy && tx_q.count[1];
    tx_d.pin_data = tx_q.busy && tx_shift_q[0];
    if (tx_start) begin
      tx_d.count = '0;
      tx_d.busy  = 1'b1;
    end else if (tx_q.busy) begin
      tx_d.count = tx_q.count + 1'b1;
      if (tx_q.count == '1) begin
        tx_d.busy = 1'b0;
        tx_d.gap  = GAP_W'(SB_GAP_CYCLES);
      end
    end else if (tx_q.gap != '0) begin
      tx_d.gap = tx_q.gap - 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(tx_state_t))
  ) u_tx_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (tx_d),
      .q       (tx_q),
      .mismatch(tx_mismatch)
  );

  // message bits, read only while busy
  always_ff @(posedge clk) begin
    if (tx_start) begin
      tx_shift_q <= {sb_crc(eng_phy_msg[FIELD_W-1:0]), eng_phy_msg[FIELD_W-1:0]};
    end else if (tx_shift) begin
      tx_shift_q <= tx_shift_q >> 1;
    end
  end

  // a majority gate holds its output while one input changes, so the voted pins cannot glitch
  assign sb_tx_clk  = tx_q.pin_clk;
  assign sb_tx_data = tx_q.pin_data;

  // receive
  typedef struct packed {
    logic              clk_last;
    logic [BIT_W-1:0]  bit_count;
    logic [IDLE_W-1:0] idle;
    logic              check;
    logic              msg_valid;
    logic              crc_error;
  } rx_state_t;

  rx_state_t rx_q;
  rx_state_t rx_d;
  logic [2:0] rx_mismatch;
  logic rx_clk_sync;
  logic rx_data_sync;
  logic rx_rise;
  logic [SB_MSG_W-2:0] rx_shift_q;
  logic [SB_MSG_W-1:0] rx_word;
  logic rx_last_bit;
  logic rx_crc_ok;

  ptd_sync #(
      .WIDTH(2)
  ) u_rx_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({sb_rx_clk, sb_rx_data}),
      .sync_out({rx_clk_sync, rx_data_sync})
  );

  assign rx_rise = rx_clk_sync && !rx_q.clk_last;
  assign rx_word = {rx_data_sync, rx_shift_q};
  assign rx_last_bit = rx_rise && rx_q.bit_count == '1;

  // crc check one cycle after the last bit
  assign rx_crc_ok = sb_crc(phy_eng_rx_msg[FIELD_W-1:0]) == phy_eng_rx_msg.crc;

  always_comb begin
    rx_d = rx_q;
    rx_d.clk_last = rx_clk_sync;
    rx_d.check = rx_last_bit;
    rx_d.msg_valid = rx_q.check && rx_crc_ok;
    rx_d.crc_error = rx_q.check && !rx_crc_ok;
    if (rx_rise) begin
      rx_d.bit_count = rx_q.bit_count + 1'b1;
      rx_d.idle = '0;
    end else begin
      if (rx_q.idle != IDLE_W'(IDLE_LIMIT)) begin
        rx_d.idle = rx_q.idle + 1'b1;
      end
      // a stalled message is abandoned
      if (rx_q.idle == IDLE_W'(IDLE_LIMIT - 1)) begin
        rx_d.bit_count = '0;
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(rx_state_t))
  ) u_rx_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (rx_d),
      .q       (rx_q),
      .mismatch(rx_mismatch)
  );

  // message bits, read only under the voted check and valid strobes
  always_ff @(posedge clk) begin
    if (rx_rise) begin
      rx_shift_q <= rx_word[SB_MSG_W-1:1];
      if (rx_q.bit_count == '1) phy_eng_rx_msg <= rx_word;
    end
  end

  assign phy_eng_rx_valid  = rx_q.msg_valid;
  assign phy_eng_crc_error = rx_q.crc_error;
  assign phy_eng_mismatch  = (|tx_mismatch) || (|rx_mismatch);

endmodule
