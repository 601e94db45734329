rtl/sideband/ptd_sb_phy.sv
rtl/sideband/ptd_sb_engine.sv
