rtl/link/ptd_link_fsm_pkg.sv
rtl/link/ptd_link_fsm_core.sv
rtl/link/ptd_link_fsm.sv
