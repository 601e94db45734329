+incdir+dv/tb
+incdir+dv/unit/axi
-f rtl/common/common.f
-f rtl/bridge/axi.f
-f rtl/bridge/axi_chk.f
dv/unit/axi/ptd_axi_tb_link.sv
dv/unit/axi/ptd_axi_tb.sv
