+define+DBK_CORE_ETA=8
+define+DBK_CORE_PHI=12
+define+DBK_JET_WINDOW=9
-f dv/unit/jet/tb.f
dv/common/tb_build_check.sv
dv/unit/jet_e8p12/tb_jet_e8p12.sv
