-f rtl/link_rx/link_rx.f
dv/unit/link_rx/tb_link_rx.sv
