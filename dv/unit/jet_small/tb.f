+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
+define+DBK_JET_WINDOW=7
-f dv/unit/jet/tb.f
dv/unit/jet_small/tb_jet_small.sv
