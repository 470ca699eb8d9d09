+incdir+rtl/common
rtl/common/dbk_pkg.sv
rtl/common/dbk_reg_pkg.sv
rtl/common/dbk_param_regs.sv
rtl/common/dbk_sync.sv
rtl/common/dbk_reset_sync.sv
rtl/common/dbk_ram_noise.sv
rtl/common/dbk_ram_sp.sv
rtl/common/dbk_ram_sp_staged.sv
rtl/common/dbk_ram_1r1w.sv
rtl/common/dbk_fifo.sv
rtl/common/dbk_clock_gate.sv
