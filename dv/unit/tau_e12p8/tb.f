+define+DBK_CORE_ETA=12
+define+DBK_CORE_PHI=8
-f dv/unit/egamma/tb.f
dv/common/tb_build_check.sv
dv/unit/tau_e12p8/tb_tau_e12p8.sv
