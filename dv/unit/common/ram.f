-f rtl/common/common.f
-f rtl/common/chk.f
dv/unit/common/tb_ram_1p_env.sv
dv/unit/common/tb_ram_2p_env.sv
dv/unit/common/tb_ram.sv
