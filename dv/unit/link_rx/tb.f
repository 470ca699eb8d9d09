-f rtl/link_rx/link_rx.f
dv/cov/dbk_cov_lane.sv
dv/cov/dbk_cov_lane_bind.sv
dv/checkers/dbk_lane_rx_chk.sv
dv/unit/link_rx/tb_link_rx.sv
