+incdir+../../rtl
../../rtl/lia_common_pkg.sv
../../rtl/lia_corr_pkg.sv
../../rtl/lia_corr_match.sv
../../rtl/lia_corr_merge.sv
unit/tb_corr_match.sv
