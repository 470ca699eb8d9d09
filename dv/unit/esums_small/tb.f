+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
+define+DBK_JET_WINDOW=7
+define+DBK_NUM_OBJECTS=8
-f dv/unit/esums/tb.f
dv/unit/esums_small/tb_esums_small.sv
