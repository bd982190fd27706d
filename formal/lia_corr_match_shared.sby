[options]
mode bmc
depth 64

[engines]
abc bmc3

[script]
read_slang -DFORMAL -G HALF_WIDTH_LIMIT=1 -G CHECKS=2 -G TRACKERS=2 lia_common_pkg.sv lia_corr_pkg.sv lia_corr_formal_pkg.sv lia_corr_match.sv lia_corr_merge.sv lia_corr_match_props.sv lia_corr_match_check.sv --top lia_corr_match_check
prep -top lia_corr_match_check

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_corr_pkg.sv
lia_corr_formal_pkg.sv
../rtl/lia_corr_match.sv
../rtl/lia_corr_merge.sv
lia_corr_match_props.sv
lia_corr_match_check.sv
