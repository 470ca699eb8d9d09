rtl/egamma/dbk_egamma_pkg.sv
rtl/egamma/dbk_egamma_row.sv
rtl/egamma/dbk_egamma_window.sv
rtl/egamma/dbk_egamma_maxima.sv
rtl/egamma/dbk_egamma_sums.sv
rtl/egamma/dbk_egamma_tile.sv
rtl/egamma/dbk_egamma_cut.sv
rtl/egamma/dbk_egamma.sv
