// An elaboration $fatal must stop the build, which -Wno-fatal would not
-Werror-USERFATAL
-f rtl/sorter/sorter.f
dv/unit/sorter/tb_sorter_shape.sv
dv/unit/sorter/tb_sorter_sizes.sv
dv/formal/dbk_sort_rank_pkg.sv
dv/formal/dbk_sorter_sva.sv
