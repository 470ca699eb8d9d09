// Reference checkers bound into the RTL units of every simulation build
dv/checkers/dbk_esums_chk.sv
dv/checkers/dbk_pileup_chk.sv
