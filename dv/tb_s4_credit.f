-f dv/tb_s4.f
dv/tb/tb_credit_probe.sv
