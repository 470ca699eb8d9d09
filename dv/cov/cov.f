dv/cov/dbk_cov_pkg.sv
dv/cov/dbk_cov_towers.sv
dv/cov/dbk_cov_data.sv
dv/cov/dbk_cov_ctrl.sv
dv/cov/dbk_cov_halo.sv
dv/cov/dbk_cov_lane.sv
dv/cov/dbk_cov_sums.sv
dv/cov/dbk_cov_tau.sv
dv/cov/dbk_cov_bind.sv
dv/cov/dbk_cov_halo_bind.sv
dv/cov/dbk_cov_lane_bind.sv
dv/cov/dbk_cov_tau_bind.sv
