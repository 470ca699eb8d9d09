rtl/link_rx/dbk_link_pkg.sv
rtl/link_rx/dbk_lane_rx.sv
rtl/link_rx/dbk_link_rx_regs.sv
rtl/link_rx/dbk_link_select.sv
rtl/link_rx/dbk_link_align.sv
rtl/link_rx/dbk_link_rx.sv
