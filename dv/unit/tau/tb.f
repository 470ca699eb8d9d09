-f dv/unit/egamma/tb.f
dv/unit/tau/tb_tau.sv
