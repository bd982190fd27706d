[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL lia_common_pkg.sv lia_cfg_fast_pkg.sv lia_pkg.sv lia_reg_pkg.sv lia_sync.sv lia_tmr_copy.sv lia_tmr_reg.sv lia_tap.sv lia_tap_check.sv --top lia_tap_check
prep -top lia_tap_check

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_cfg_fast_pkg.sv
../rtl/lia_pkg.sv
../rtl/lia_reg_pkg.sv
../rtl/lia_sync.sv
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_tap.sv
lia_tap_check.sv
