rtl/readout/dbk_readout_pkg.sv
rtl/readout/dbk_readout_regs.sv
rtl/readout/dbk_readout_ser.sv
rtl/readout/dbk_readout_copy.sv
rtl/readout/dbk_readout.sv
