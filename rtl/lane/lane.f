rtl/lane/ptd_lane_tx.sv
rtl/lane/ptd_lane_rx.sv
