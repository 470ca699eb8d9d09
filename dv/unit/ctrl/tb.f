rtl/ctrl/dbk_apb_slave.sv
rtl/ctrl/dbk_reg_master.sv
rtl/ctrl/dbk_timing.sv
rtl/ctrl/dbk_run_ctrl.sv
rtl/ctrl/dbk_ctrl_regs.sv
rtl/ctrl/dbk_ctrl.sv
dv/unit/ctrl/tb_ctrl.sv
dv/formal/dbk_ctrl_sva.sv
