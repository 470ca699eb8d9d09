+define+DBK_CORE_ETA=8
+define+DBK_CORE_PHI=12
+define+DBK_JET_WINDOW=9
-f dv/unit/esums/tb.f
dv/common/tb_build_check.sv
dv/unit/esums_e8p12/tb_esums_e8p12.sv
