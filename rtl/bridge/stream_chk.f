rtl/bridge/ptd_axis_tx_chk.sv
rtl/bridge/ptd_axis_rx_chk.sv
