// Reference checkers bound into the RTL units of every simulation build
dv/checkers/dbk_esums_chk.sv
dv/checkers/dbk_pileup_chk.sv
dv/checkers/dbk_tower_cal_select_chk.sv
dv/checkers/dbk_tower_cal_layer_chk.sv
dv/checkers/dbk_jet_seed_frame_chk.sv
dv/checkers/dbk_jet_seed_flag_chk.sv
dv/checkers/dbk_jet_cand_chk.sv
dv/checkers/dbk_readout_regs_chk.sv
dv/checkers/dbk_readout_chk.sv
dv/checkers/dbk_lane_rx_chk.sv
dv/checkers/dbk_timing_ref.sv
dv/checkers/dbk_timing_chk.sv
dv/checkers/dbk_apb_slave_chk.sv
dv/checkers/dbk_reg_master_chk.sv
