rtl/top/dbk_top_glue.sv
rtl/top/dbk_top.sv
