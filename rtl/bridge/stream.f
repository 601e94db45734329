rtl/bridge/ptd_axis_tx.sv
rtl/bridge/ptd_axis_rx.sv
