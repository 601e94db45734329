-f rtl/ptd_s4.f
-f rtl/ptd_chk_s4.f
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_phy.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_reset_check.sv
dv/tb/tb_known_check.sv
dv/tb/tb_voted_probe.sv
dv/tb/tb_test.sv
dv/tb/tb_top_s4.sv
dv/tb/tb_upset_s4.sv
dv/tb/tb_ecc_s4.sv
dv/tb/tb_payload_s4.sv
