rtl/link/ptd_link_fsm.sv
