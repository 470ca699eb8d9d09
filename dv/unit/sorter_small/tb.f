+define+DBK_CORE_ETA=4
+define+DBK_CORE_PHI=8
+define+DBK_NUM_OBJECTS=8
// An elaboration $fatal must stop the build, which -Wno-fatal would not
-Werror-USERFATAL
-f rtl/sorter/sorter.f
dv/unit/sorter/tb_sorter_shape.sv
dv/unit/sorter/tb_sorter_sizes.sv
dv/unit/sorter_small/tb_sorter_small.sv
dv/formal/dbk_sort_rank_pkg.sv
dv/formal/dbk_sorter_sva.sv
