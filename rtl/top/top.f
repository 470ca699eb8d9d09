rtl/top/dbk_top.sv
