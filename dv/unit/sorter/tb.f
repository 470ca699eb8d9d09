-f dv/unit/sorter/common.f
dv/unit/sorter/tb_sorter.sv
