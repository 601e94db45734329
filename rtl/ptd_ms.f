-f rtl/ptd_link.f
-f rtl/bridge/axi.f
rtl/top/ptd_top_ms.sv
