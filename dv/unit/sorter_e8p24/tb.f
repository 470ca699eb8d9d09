+define+DBK_CORE_ETA=8
+define+DBK_CORE_PHI=24
+define+DBK_NUM_OBJECTS=16
-f dv/unit/sorter/common.f
dv/unit/sorter_e8p24/tb_sorter_e8p24.sv
