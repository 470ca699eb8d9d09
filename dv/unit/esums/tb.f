-f rtl/esums/esums.f
dv/unit/esums/tb_esums.sv
