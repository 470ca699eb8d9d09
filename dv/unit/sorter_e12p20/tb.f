+define+DBK_CORE_ETA=12
+define+DBK_CORE_PHI=20
+define+DBK_NUM_OBJECTS=12
-f dv/unit/sorter/common.f
dv/unit/sorter_e12p20/tb_sorter_e12p20.sv
