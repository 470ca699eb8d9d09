[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
smtbmc --nomem yices

[script]
read_slang -D SYNTHESIS -I . --top fv_readout dbk_pkg.sv dbk_reg_pkg.sv dbk_fifo.sv dbk_readout_pkg.sv dbk_readout_regs.sv dbk_readout_ser.sv dbk_readout_copy.sv dbk_readout.sv fv_ram_sp.sv fv_ram_sp_staged.sv fv_readout.sv
prep -top fv_readout
flatten
setundef -undriven -anyseq

[files]
../../rtl/common/dbk_assert.svh
../../rtl/common/dbk_pkg.sv
../../rtl/common/dbk_reg_pkg.sv
../../rtl/common/dbk_fifo.sv
../../rtl/readout/dbk_readout_pkg.sv
../../rtl/readout/dbk_readout_regs.sv
../../rtl/readout/dbk_readout_ser.sv
../../rtl/readout/dbk_readout_copy.sv
../../rtl/readout/dbk_readout.sv
fv_ram_sp.sv
fv_ram_sp_staged.sv
fv_readout.sv
