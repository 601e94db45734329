+incdir+dv/tb
-f rtl/common/common.f
-f rtl/flit/flit.f
-f rtl/flit/chk.f
dv/unit/flit/tb_tx_arbiter.sv
