-f rtl/ptd_ms.f
-f rtl/ptd_chk_ms.f
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_phy.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_axi_manager.sv
dv/tb/tb_axi_memory.sv
dv/tb/tb_reset_check.sv
dv/tb/tb_known_check.sv
dv/tb/tb_voted_probe.sv
dv/tb/tb_test.sv
dv/tb/tb_top_ms.sv
dv/tb/tb_upset_ms.sv
dv/tb/tb_ecc_ms.sv
dv/tb/tb_payload_ms.sv
