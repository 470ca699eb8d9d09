+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
+define+DBK_NUM_OBJECTS=8
-f dv/unit/sorter/common.f
dv/unit/sorter_small/tb_sorter_small.sv
