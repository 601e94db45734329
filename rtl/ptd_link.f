-f rtl/common/common.f
-f rtl/lane/lane.f
-f rtl/sideband/sideband.f
-f rtl/link/link.f
-f rtl/retry/retry.f
-f rtl/flit/flit.f
-f rtl/ctrl/ctrl.f
-f rtl/bridge/stream.f
rtl/top/ptd_link_core.sv
