rtl/common/ptd_pkg.sv
rtl/common/ptd_secded_pkg.sv
rtl/link/ptd_link_fsm_pkg.sv
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_phy.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_axi_manager.sv
dv/tb/tb_axi_memory.sv
dv/tb/tb_reset_check.sv
dv/tb/tb_known_check.sv
dv/tb/tb_test.sv
dv/tb/tb_top_ms.sv
dv/tb/tb_netlist.sv
dv/tb/tb_netlist_ms.sv
