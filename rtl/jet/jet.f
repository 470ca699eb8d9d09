rtl/jet/dbk_jet_pkg.sv
rtl/jet/dbk_jet_feed.sv
rtl/jet/dbk_jet_seed_frame.sv
rtl/jet/dbk_jet_seed_vmax.sv
rtl/jet/dbk_jet_seed_hmax.sv
rtl/jet/dbk_jet_seed_flag.sv
rtl/jet/dbk_jet_seed.sv
rtl/jet/dbk_jet_sum.sv
rtl/jet/dbk_jet_batch.sv
rtl/jet/dbk_jet_tile.sv
rtl/jet/dbk_jet_cand.sv
rtl/jet/dbk_jet.sv
