+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
-f dv/unit/egamma/tb.f
dv/unit/tau_small/tb_tau_small.sv
