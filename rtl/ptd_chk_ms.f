-f rtl/ptd_chk_link.f
-f rtl/bridge/axi_chk.f
