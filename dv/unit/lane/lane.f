rtl/common/ptd_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
+incdir+dv/tb
-f rtl/lane/lane.f
-f rtl/lane/chk.f
dv/unit/lane/tb_lane.sv
