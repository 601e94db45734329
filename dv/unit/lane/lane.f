rtl/common/ptd_pkg.sv
-f rtl/lane/lane.f
-f rtl/lane/chk.f
dv/unit/lane/tb_lane.sv
