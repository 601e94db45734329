rtl/common/ptd_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
-f rtl/lane/lane.f
-f rtl/lane/chk.f
dv/unit/lane/tb_lane.sv
