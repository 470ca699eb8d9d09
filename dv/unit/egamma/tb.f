-f rtl/egamma/egamma.f
dv/unit/egamma/tb_egamma.sv
