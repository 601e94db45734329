bind tb_top_s4 tb_reset_tree u_reset_tree ();
