[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL lia_tmr_copy.sv lia_tmr_reg.sv lia_fast_strobe.sv lia_fast_strobe_check.sv --top lia_fast_strobe_check
prep -top lia_fast_strobe_check

[files]
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_fast_strobe.sv
lia_fast_strobe_check.sv
