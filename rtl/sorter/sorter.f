rtl/sorter/dbk_sorter.sv
