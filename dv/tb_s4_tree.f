-f dv/tb_s4.f
dv/tb/tb_reset_tree.sv
dv/tb/tb_reset_tree_s4.sv
