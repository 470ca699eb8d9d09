[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top fv_timing dbk_pkg.sv dbk_timing.sv fv_timing.sv
prep -top fv_timing
flatten
setundef -undriven -anyseq

[files]
../../rtl/common/dbk_assert.svh
../../rtl/common/dbk_pkg.sv
../../rtl/ctrl/dbk_timing.sv
fv_timing.sv
