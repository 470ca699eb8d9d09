[tasks]
prove

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top fv_lane_slots dbk_pkg.sv dbk_link_pkg.sv dbk_lane_rx.sv dbk_lane_rx_chk.sv fv_ram_1r1w.sv fv_lane_slots.sv
prep -top fv_lane_slots
flatten
setundef -undriven -anyseq

[files]
../../rtl/common/dbk_assert.svh
../../rtl/common/dbk_pkg.sv
../../rtl/link_rx/dbk_link_pkg.sv
../../rtl/link_rx/dbk_lane_rx.sv
../checkers/dbk_lane_rx_chk.sv
fv_ram_1r1w.sv
fv_lane_slots.sv
