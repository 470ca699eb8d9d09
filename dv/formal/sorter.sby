[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 14

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FV_DEPTH=14 -I . --unroll-limit=100000 --top fv_sorter dbk_pkg.sv dbk_sorter_pkg.sv dbk_sort_net.sv dbk_sorter.sv dbk_sort_rank_pkg.sv fv_sorter.sv
prep -top fv_sorter
flatten
setundef -undriven -anyseq

[files]
../../rtl/common/dbk_assert.svh
../../rtl/common/dbk_pkg.sv
../../rtl/sorter/dbk_sorter_pkg.sv
../../rtl/sorter/dbk_sort_net.sv
../../rtl/sorter/dbk_sorter.sv
dbk_sort_rank_pkg.sv
fv_sorter.sv
