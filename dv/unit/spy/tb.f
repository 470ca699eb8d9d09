rtl/spy/dbk_spy_ring.sv
rtl/spy/dbk_spy.sv
dv/unit/spy/tb_spy.sv
