+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
+define+DBK_JET_WINDOW=7
+define+DBK_NUM_OBJECTS=8
-f dv/unit/tower_cal/tb.f
dv/unit/tower_cal_small/tb_tower_cal_small.sv
