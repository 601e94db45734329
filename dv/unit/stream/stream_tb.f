+incdir+dv/tb
-f rtl/common/common.f
-f rtl/common/chk.f
-f rtl/bridge/stream.f
-f rtl/bridge/stream_chk.f
dv/unit/stream/tb_stream.sv
