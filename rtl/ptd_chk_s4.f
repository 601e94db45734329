-f rtl/ptd_chk_link.f
