+incdir+dv/common
rtl/jet/dbk_jet_pkg.sv
-f rtl/esums/esums.f
dv/common/tb_reg_bus_if.sv
dv/common/tb_bus_pkg.sv
dv/cov/dbk_cov_sums.sv
dv/checkers/dbk_esums_chk.sv
dv/unit/esums/tb_esums.sv
