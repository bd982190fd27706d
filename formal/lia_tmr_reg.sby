[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lia_tmr_copy.sv lia_tmr_reg.sv lia_tmr_reg_check.sv --top lia_tmr_reg_check
prep -top lia_tmr_reg_check

[files]
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
lia_tmr_reg_check.sv
