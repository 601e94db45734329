module link_sb_monitor
  import ptd_pkg::*;
(
    input  logic                       enable,
    // transmitter pins, in the transmitter's clock
    input  logic                       tx_clk,
    input  logic                       tx_rst_n,
    input  logic                       pin_clk,
    input  logic                       pin_data,
    // receiver strobes, in the receiver's clock
    input  logic                       rx_clk,
    input  logic                       rx_rst_n,
    input  logic                       rx_valid,
    input  sb_msg_t                    rx_msg,
    input  logic                       rx_crc_error,
    output logic        [SB_MSG_W-1:0] last_sent,
    output int unsigned                bits,
    output int unsigned                sent,
    output int unsigned                bad_crc_sent,
    output int unsigned                delivered,
    output int unsigned                dropped,
    output int unsigned                corrupt
);

  localparam int unsigned FIELD_W = SB_MSG_W - SB_CRC_W;
  localparam int unsigned NEW_MESSAGE_LOW = 8;

  logic [SB_MSG_W-1:0] sent_queue[$];
  logic [SB_MSG_W-1:0] word = '0;
  logic pin_clk_last = 1'b0;
  int unsigned low = NEW_MESSAGE_LOW;

  initial begin
    last_sent = '0;
    bits = 0;
    sent = 0;
    bad_crc_sent = 0;
    delivered = 0;
    dropped = 0;
    corrupt = 0;
  end

  // crc-8 of the interface specification, polynomial 0x07, initial 0xff, in sending order
  function automatic logic [SB_CRC_W-1:0] spec_crc8(input logic [SB_MSG_W-1:0] message);
    logic [SB_CRC_W-1:0] crc;
    crc = 8'hFF;
    for (int i = 0; i < FIELD_W; i++) begin
      if (crc[SB_CRC_W-1] ^ message[i]) crc = (crc << 1) ^ 8'h07;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  // one bit per rising pin clock, a message after a long low phase
  always @(posedge tx_clk) begin
    if (!tx_rst_n || !enable) begin
      bits = 0;
      low  = NEW_MESSAGE_LOW;
    end else begin
      if (pin_clk && !pin_clk_last) begin
        if (low >= NEW_MESSAGE_LOW) bits = 0;
        if (bits < SB_MSG_W) word[bits] = pin_data;
        bits++;
        if (bits == SB_MSG_W) begin
          sent++;
          last_sent = word;
          if (word[SB_MSG_W-1-:SB_CRC_W] != spec_crc8(word)) begin
            bad_crc_sent++;
            $error("sideband message %h sent with a bad crc", word);
          end
          sent_queue.push_back(word);
        end
      end
      low = pin_clk ? 0 : low + 1;
    end
    pin_clk_last = pin_clk;
  end

  // every message on the wire is delivered as sent or dropped with a crc error
  always @(posedge rx_clk) begin
    if (enable && rx_rst_n && (rx_valid || rx_crc_error)) begin
      if (sent_queue.size() == 0) begin
        corrupt++;
        $error("sideband receiver strobed with no message sent");
      end else if (rx_crc_error) begin
        dropped++;
        void'(sent_queue.pop_front());
      end else begin
        if (rx_msg !== sent_queue[0]) begin
          corrupt++;
          $error("sideband message %h delivered as %h", sent_queue[0], rx_msg);
        end else begin
          delivered++;
        end
        void'(sent_queue.pop_front());
      end
    end
  end

endmodule
