+define+DBK_CORE_ETA=8
+define+DBK_CORE_PHI=12
-f rtl/egamma/egamma.f
dv/common/tb_reg_bus_if.sv
dv/common/tb_bus_pkg.sv
dv/unit/egamma/tb_egamma.sv
dv/unit/tau_e8p12/tb_tau_e8p12.sv
