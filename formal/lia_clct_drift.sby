[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lia_common_pkg.sv lia_clct_pkg.sv lia_clct_pattern_drift.sv lia_clct_drift_check.sv --top lia_clct_drift_check
prep -top lia_clct_drift_check

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_clct_pkg.sv
../rtl/lia_clct_pattern_drift.sv
lia_clct_drift_check.sv
