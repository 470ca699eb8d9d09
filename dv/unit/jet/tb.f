-f rtl/pileup/pileup.f
dv/checkers/dbk_pileup_chk.sv
-f rtl/jet/jet.f
dv/checkers/dbk_jet_seed_frame_chk.sv
dv/checkers/dbk_jet_seed_flag_chk.sv
dv/checkers/dbk_jet_cand_chk.sv
dv/common/tb_reg_bus_if.sv
dv/common/tb_bus_pkg.sv
dv/unit/jet/jet_model_pkg.sv
dv/unit/jet/tb_jet.sv
