rtl/sideband/ptd_sb_engine_chk.sv
