module ptd_sb_engine
  import ptd_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  // pins, rx pins are asynchronous
  output logic sb_tx_clk,
  output logic sb_tx_data,
  input  logic sb_rx_clk,
  input  logic sb_rx_data
  // link state machine side: the designer's ports
);
endmodule
