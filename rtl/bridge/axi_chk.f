rtl/bridge/ptd_axi_sub_chk.sv
rtl/bridge/ptd_axi_mgr_chk.sv
