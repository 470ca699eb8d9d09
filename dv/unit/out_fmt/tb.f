rtl/out_fmt/dbk_out_fmt.sv
dv/unit/out_fmt/tb_out_fmt.sv
