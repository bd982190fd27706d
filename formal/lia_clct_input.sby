[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL lia_common_pkg.sv lia_clct_pkg.sv lia_sync.sv lia_tmr_copy.sv lia_tmr_reg.sv lia_input_automask.sv lia_clct_input_sample.sv lia_clct_triad.sv lia_clct_input_persist.sv lia_clct_input.sv lia_clct_triad_ref.sv lia_clct_input_check.sv --top lia_clct_input_check
prep -top lia_clct_input_check

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_clct_pkg.sv
../rtl/lia_sync.sv
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_input_automask.sv
../rtl/lia_clct_input_sample.sv
../rtl/lia_clct_triad.sv
../rtl/lia_clct_input_persist.sv
../rtl/lia_clct_input.sv
lia_clct_triad_ref.sv
lia_clct_input_check.sv
