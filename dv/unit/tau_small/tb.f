+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
-f rtl/egamma/egamma.f
dv/common/tb_reg_bus_if.sv
dv/common/tb_bus_pkg.sv
dv/unit/egamma/tb_egamma.sv
dv/unit/tau_small/tb_tau_small.sv
