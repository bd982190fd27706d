-F ../rtl/lia_corr.f
+incdir+tb
+incdir+corr/tb
+incdir+corr/model
common/lia_ref_fast_pkg.sv
corr/model/lia_corr_ref_pkg.sv
corr/tb/lia_corr_tb_pkg.sv
corr/tb/tb_corr.sv
../formal/lia_corr_formal_pkg.sv
../formal/lia_corr_match_props.sv
corr/tb/lia_corr_tb_props.sv
