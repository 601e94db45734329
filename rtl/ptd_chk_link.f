-f rtl/common/chk.f
-f rtl/lane/chk.f
-f rtl/sideband/chk.f
-f rtl/link/chk.f
-f rtl/retry/chk.f
-f rtl/flit/chk.f
-f rtl/bridge/stream_chk.f
-f rtl/ctrl/chk.f
