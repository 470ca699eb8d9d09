rtl/pileup/dbk_recip_pkg.sv
rtl/pileup/dbk_pileup_pkg.sv
rtl/pileup/dbk_pileup.sv
