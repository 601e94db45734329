rtl/bridge/ptd_axi_sub_tracker.sv
rtl/bridge/ptd_axi_sub_queue.sv
rtl/bridge/ptd_axi_sub_stage.sv
rtl/bridge/ptd_axi_sub_req.sv
rtl/bridge/ptd_axi_sub_rsp.sv
rtl/bridge/ptd_axi_sub.sv
rtl/bridge/ptd_axi_mgr_req.sv
rtl/bridge/ptd_axi_mgr_rsp.sv
rtl/bridge/ptd_axi_mgr.sv
