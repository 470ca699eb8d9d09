rtl/sorter/dbk_sorter_pkg.sv
rtl/sorter/dbk_sort_net.sv
rtl/sorter/dbk_sorter.sv
