rtl/egamma/dbk_egamma_pkg.sv
rtl/egamma/dbk_egamma.sv
