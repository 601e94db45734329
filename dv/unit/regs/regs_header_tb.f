rtl/common/ptd_pkg.sv
dv/unit/regs/tb_regs_header.sv
