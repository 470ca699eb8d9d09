-f rtl/egamma/egamma.f
dv/common/tb_reg_bus_if.sv
dv/common/tb_bus_pkg.sv
dv/unit/egamma/tb_egamma.sv
dv/unit/tau/tb_tau.sv
