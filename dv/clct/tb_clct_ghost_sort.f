+incdir+../../rtl
../../rtl/lia_common_pkg.sv
../../rtl/lia_clct_pkg.sv
../../rtl/lia_ghost.sv
../../rtl/lia_best_two.sv
../../rtl/lia_clct_ghost_sort.sv
unit/tb_clct_ghost_sort.sv
