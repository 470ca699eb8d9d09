rtl/sorter/dbk_sorter.sv
dv/unit/sorter/tb_sorter_shape.sv
dv/unit/sorter/tb_sorter.sv
