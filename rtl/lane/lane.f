rtl/lane/ptd_prbs.sv
rtl/lane/ptd_prbs_check.sv
rtl/lane/ptd_scrambler.sv
rtl/lane/ptd_lane_tx.sv
rtl/lane/ptd_lane_align.sv
rtl/lane/ptd_lane_test.sv
rtl/lane/ptd_lane_deskew.sv
rtl/lane/ptd_lane_rx.sv
