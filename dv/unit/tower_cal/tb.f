-f rtl/tower_cal/tower_cal.f
-f rtl/tower_stream/tower_stream.f
dv/unit/tower_cal/tb_tower_cal.sv
