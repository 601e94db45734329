+incdir+dv/tb
-f rtl/common/common.f
-f rtl/common/chk.f
-f rtl/retry/retry.f
-f rtl/retry/chk.f
dv/unit/retry/tb_retry.sv
