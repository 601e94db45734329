rtl/ctrl/ptd_regs.sv
