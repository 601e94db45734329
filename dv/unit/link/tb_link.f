+incdir+dv/tb
-f rtl/common/common.f
-f rtl/sideband/sideband.f
-f rtl/link/link.f
-f rtl/common/chk.f
-f rtl/sideband/chk.f
-f rtl/link/chk.f
dv/unit/link/link_lane_model.sv
dv/unit/link/link_sb_wire.sv
dv/unit/link/link_sb_monitor.sv
dv/unit/link/tb_link.sv
