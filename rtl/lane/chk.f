rtl/lane/ptd_lane_tx_chk.sv
rtl/lane/ptd_lane_deskew_chk.sv
rtl/lane/ptd_lane_rx_chk.sv
