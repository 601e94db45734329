-f rtl/ptd_link.f
rtl/top/ptd_top_s4.sv
