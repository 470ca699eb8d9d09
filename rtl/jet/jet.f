rtl/jet/dbk_jet_pkg.sv
rtl/jet/dbk_jet_seed.sv
rtl/jet/dbk_jet_sum.sv
rtl/jet/dbk_jet.sv
