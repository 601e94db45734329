-f rtl/common/common.f
-f rtl/common/chk.f
dv/unit/common/tb_fifo_env.sv
dv/unit/common/tb_fifo.sv
