+incdir+dv/top
dv/top/tb_apb_if.sv
dv/top/tb_pkg.sv
dv/top/tb_top.sv
