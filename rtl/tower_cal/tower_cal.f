rtl/tower_cal/dbk_cal_pkg.sv
rtl/tower_cal/dbk_tower_cal_layer.sv
rtl/tower_cal/dbk_tower_cal_bank.sv
rtl/tower_cal/dbk_tower_cal_port.sv
rtl/tower_cal/dbk_tower_cal_regs.sv
rtl/tower_cal/dbk_tower_cal_ctrl.sv
rtl/tower_cal/dbk_tower_cal_select.sv
rtl/tower_cal/dbk_tower_cal_assemble.sv
rtl/tower_cal/dbk_tower_cal.sv
