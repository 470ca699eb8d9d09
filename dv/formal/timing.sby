[tasks]
prove
cover
drop_cov

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 16
drop_cov: mode cover
drop_cov: depth 300
drop_cov: skip 299

[engines]
smtbmc yices

[script]
~drop_cov: read_slang -D SYNTHESIS -I . --top fv_timing dbk_pkg.sv dbk_timing.sv dbk_timing_ref.sv fv_timing.sv
drop_cov: read_slang -D SYNTHESIS -D FV_DROP_COVER -I . --top fv_timing dbk_pkg.sv dbk_timing.sv dbk_timing_ref.sv fv_timing.sv
prep -top fv_timing
flatten
setundef -undriven -anyseq

[files]
../../rtl/common/dbk_assert.svh
../../rtl/common/dbk_pkg.sv
../../rtl/ctrl/dbk_timing.sv
../checkers/dbk_timing_ref.sv
fv_timing.sv
