-f dv/tb_ms.f
dv/tb/tb_reset_tree.sv
dv/tb/tb_reset_tree_ms.sv
