rtl/readout/dbk_readout_pkg.sv
rtl/readout/dbk_readout_regs.sv
rtl/readout/dbk_readout_ser.sv
rtl/readout/dbk_readout_copy.sv
rtl/readout/dbk_readout.sv
dv/checkers/dbk_readout_regs_chk.sv
dv/checkers/dbk_readout_chk.sv
dv/unit/readout/tb_readout.sv
