rtl/ctrl/dbk_apb_slave.sv
rtl/ctrl/dbk_reg_master.sv
rtl/ctrl/dbk_timing.sv
rtl/ctrl/dbk_run_ctrl.sv
rtl/ctrl/dbk_ctrl_regs.sv
rtl/ctrl/dbk_ctrl.sv
rtl/jet/dbk_jet_pkg.sv
rtl/pileup/dbk_pileup_pkg.sv
rtl/top/dbk_top_glue.sv
dv/unit/ctrl/tb_ctrl.sv
dv/formal/dbk_apb_access_track.sv
dv/formal/dbk_ctrl_sva.sv
dv/checkers/dbk_timing_ref.sv
dv/checkers/dbk_timing_chk.sv
dv/checkers/dbk_apb_slave_chk.sv
dv/checkers/dbk_reg_master_chk.sv
