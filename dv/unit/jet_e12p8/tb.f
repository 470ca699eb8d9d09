+define+DBK_CORE_ETA=12
+define+DBK_CORE_PHI=8
+define+DBK_JET_WINDOW=7
-f dv/unit/jet/tb.f
dv/common/tb_build_check.sv
dv/unit/jet_e12p8/tb_jet_e12p8.sv
