+incdir+dv/tb
-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
-f rtl/ctrl/chk.f
dv/unit/regs/tb_regs.sv
