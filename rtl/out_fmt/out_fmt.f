rtl/out_fmt/dbk_out_fmt.sv
