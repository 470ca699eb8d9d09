[tasks]
access      access_group
access_cov  access_group
request
ready       ready_model
ready_cov   ready_model
error

[options]
access: mode bmc
access: depth 43
access_cov: mode cover
access_cov: depth 43
access_cov: skip 40
access_cov: vcd off
request: mode bmc
request: depth 32
ready: mode bmc
ready: depth 50
error: mode prove
ready_cov: mode cover
ready_cov: depth 50
ready_cov: skip 47
ready_cov: vcd off
multiclock on

[engines]
access: smtbmc yices
access_cov: smtbmc yices
request: abc bmc3
ready: abc bmc3
error: abc pdr
ready_cov: smtbmc yices

[script]
access_group: read_slang -D SYNTHESIS -I . --top fv_bridge dbk_pkg.sv dbk_reg_pkg.sv dbk_sync.sv dbk_reset_sync.sv dbk_apb_slave.sv dbk_reg_master.sv dbk_timing.sv dbk_run_ctrl.sv dbk_ctrl_regs.sv dbk_ctrl.sv dbk_apb_access_track.sv fv_bridge.sv
access_group: read_verilog -formal -D FV_DEPTH=43 fv_bridge_top.v
request: read_slang -D SYNTHESIS -D FV_BRIDGE_REQUEST -I . --top fv_bridge dbk_pkg.sv dbk_reg_pkg.sv dbk_sync.sv dbk_reset_sync.sv dbk_apb_slave.sv dbk_reg_master.sv dbk_timing.sv dbk_run_ctrl.sv dbk_ctrl_regs.sv dbk_ctrl.sv dbk_apb_access_track.sv fv_bridge.sv
request: read_verilog -formal -D FV_DEPTH=32 fv_bridge_top.v
ready_model: read_slang -D SYNTHESIS -D FV_BRIDGE_READY -I . --top fv_bridge dbk_pkg.sv dbk_reg_pkg.sv dbk_sync.sv dbk_reset_sync.sv dbk_apb_slave.sv dbk_reg_master.sv dbk_timing.sv dbk_run_ctrl.sv dbk_ctrl_regs.sv dbk_ctrl.sv dbk_apb_access_track.sv fv_bridge.sv
error: read_slang -D SYNTHESIS -D FV_BRIDGE_READY -D FV_BRIDGE_IN_RESET -I . --top fv_bridge dbk_pkg.sv dbk_reg_pkg.sv dbk_sync.sv dbk_reset_sync.sv dbk_apb_slave.sv dbk_reg_master.sv dbk_timing.sv dbk_run_ctrl.sv dbk_ctrl_regs.sv dbk_ctrl.sv dbk_apb_access_track.sv fv_bridge.sv
ready_model: read_verilog -formal -D FV_DEPTH=50 -D FV_CLOCK_RATIO fv_bridge_top.v
error: read_verilog -formal -D FV_DEPTH=50 fv_bridge_top.v
prep -top fv_bridge_top
flatten
setundef -undriven -anyseq

[files]
../../rtl/common/dbk_assert.svh
../../rtl/common/dbk_pkg.sv
../../rtl/common/dbk_reg_pkg.sv
../../rtl/common/dbk_sync.sv
../../rtl/common/dbk_reset_sync.sv
../../rtl/ctrl/dbk_apb_slave.sv
../../rtl/ctrl/dbk_reg_master.sv
../../rtl/ctrl/dbk_timing.sv
../../rtl/ctrl/dbk_run_ctrl.sv
../../rtl/ctrl/dbk_ctrl_regs.sv
../../rtl/ctrl/dbk_ctrl.sv
dbk_apb_access_track.sv
fv_bridge.sv
fv_bridge_top.v
