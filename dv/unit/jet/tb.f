-f rtl/pileup/pileup.f
-f rtl/jet/jet.f
dv/unit/jet/jet_model_pkg.sv
dv/unit/jet/tb_jet.sv
