+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
-f dv/unit/egamma/tb.f
dv/unit/egamma_small/tb_egamma_small.sv
