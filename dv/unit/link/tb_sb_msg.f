-f rtl/common/common.f
-f rtl/sideband/sideband.f
-f rtl/common/chk.f
-f rtl/sideband/chk.f
dv/unit/link/link_sb_monitor.sv
dv/unit/link/tb_sb_msg.sv
