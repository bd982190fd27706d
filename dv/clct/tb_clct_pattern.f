+incdir+../../rtl
../../rtl/lia_common_pkg.sv
../../rtl/lia_clct_pkg.sv
../../rtl/lia_clct_pattern_count.sv
../../rtl/lia_clct_pattern_best.sv
../../rtl/lia_clct_pattern_drift.sv
../../rtl/lia_clct_pattern.sv
unit/tb_clct_pattern.sv
