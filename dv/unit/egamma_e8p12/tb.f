+define+DBK_CORE_ETA=8
+define+DBK_CORE_PHI=12
-f dv/unit/egamma/tb.f
dv/common/tb_build_check.sv
dv/unit/egamma_e8p12/tb_egamma_e8p12.sv
