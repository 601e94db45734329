rtl/link/ptd_link_fsm_chk.sv
