[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . dbk_pkg.sv dbk_reg_pkg.sv dbk_link_pkg.sv dbk_link_rx_regs.sv lane_enable1.sv --top lane_enable1_check
hierarchy -top lane_enable1_check
setundef -undriven -anyseq
prep -top lane_enable1_check
setundef -anyseq

[files]
rtl/common/dbk_assert.svh
rtl/common/dbk_pkg.sv
rtl/common/dbk_reg_pkg.sv
rtl/link_rx/dbk_link_pkg.sv
rtl/link_rx/dbk_link_rx_regs.sv
dv/mutants/checks/lane_enable1.sv
