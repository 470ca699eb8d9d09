rtl/esums/dbk_esums_pkg.sv
rtl/esums/dbk_esums_csa.sv
rtl/esums/dbk_esums_regs.sv
rtl/esums/dbk_esums.sv
