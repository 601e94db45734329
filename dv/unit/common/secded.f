-f rtl/common/common.f
-f rtl/common/chk.f
dv/unit/common/tb_secded.sv
