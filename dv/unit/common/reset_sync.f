+incdir+dv/tb
rtl/common/ptd_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_reset_sync.sv
dv/unit/common/tb_reset_sync.sv
