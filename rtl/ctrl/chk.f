rtl/ctrl/ptd_regs_chk.sv
