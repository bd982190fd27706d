[options]
mode prove
depth 32

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G HALF_WIDTH_LIMIT=2 lia_common_pkg.sv lia_corr_pkg.sv lia_corr_formal_pkg.sv lia_corr_merge.sv lia_corr_merge_check.sv --top lia_corr_merge_check
prep -top lia_corr_merge_check

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_corr_pkg.sv
lia_corr_formal_pkg.sv
../rtl/lia_corr_merge.sv
lia_corr_merge_check.sv
