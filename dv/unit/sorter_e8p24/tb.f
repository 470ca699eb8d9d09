+define+DBK_CORE_ETA=8
+define+DBK_CORE_PHI=24
+define+DBK_NUM_OBJECTS=16
// An elaboration $fatal must stop the build, which -Wno-fatal would not
-Werror-USERFATAL
-f rtl/sorter/sorter.f
dv/unit/sorter/tb_sorter_shape.sv
dv/unit/sorter/tb_sorter_sizes.sv
dv/unit/sorter_e8p24/tb_sorter_e8p24.sv
dv/formal/dbk_sort_rank_pkg.sv
dv/formal/dbk_sorter_sva.sv
