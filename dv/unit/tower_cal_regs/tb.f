+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
+define+DBK_JET_WINDOW=7
+define+DBK_NUM_OBJECTS=8
-f rtl/tower_cal/tower_cal.f
dv/checkers/dbk_tower_cal_select_chk.sv
dv/checkers/dbk_tower_cal_layer_chk.sv
dv/unit/tower_cal_regs/ref_tower_cal_regs.sv
dv/unit/tower_cal_regs/tb_tower_cal_regs.sv
