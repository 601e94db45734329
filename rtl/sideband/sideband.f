rtl/sideband/ptd_sb_engine.sv
