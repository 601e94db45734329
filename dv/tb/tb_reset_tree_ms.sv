bind tb_top_ms tb_reset_tree u_reset_tree ();
