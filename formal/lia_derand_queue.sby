[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL lia_common_pkg.sv lia_pkg.sv lia_tmr_copy.sv lia_tmr_reg.sv lia_match_copy.sv lia_derand_queue.sv lia_derand_queue_check.sv --top lia_derand_queue_check
prep -top lia_derand_queue_check
memory_map

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_pkg.sv
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_match_copy.sv
../rtl/lia_derand_queue.sv
lia_derand_queue_check.sv
