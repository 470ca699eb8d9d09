rtl/egamma/dbk_egamma_pkg.sv
rtl/egamma/dbk_egamma.sv
dv/unit/egamma/tb_egamma.sv
