rtl/bridge/ptd_axi_sub.sv
rtl/bridge/ptd_axi_mgr.sv
