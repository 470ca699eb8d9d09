rtl/spy/dbk_spy_ring.sv
rtl/spy/dbk_spy.sv
