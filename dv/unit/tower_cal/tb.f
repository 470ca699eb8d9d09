+incdir+dv/common
-f rtl/tower_cal/tower_cal.f
-f rtl/tower_stream/tower_stream.f
dv/checkers/dbk_tower_cal_select_chk.sv
dv/checkers/dbk_tower_cal_layer_chk.sv
dv/common/tb_reg_bus_if.sv
dv/common/tb_bus_pkg.sv
dv/unit/tower_cal/tb_tower_cal.sv
