rtl/common/ptd_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
dv/unit/common/tb_tmr_reg.sv
