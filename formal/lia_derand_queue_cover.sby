[options]
mode cover
depth 48
cover_assert on

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G QUEUE_DEPTH=4 -G DATA_DEPTH=2 -G BUSY_THRESHOLD=3 -G WINDOW_MAX=2 -G BIN_W=2 lia_common_pkg.sv lia_pkg.sv lia_tmr_copy.sv lia_tmr_reg.sv lia_match_copy.sv lia_derand_queue.sv lia_derand_queue_check.sv --top lia_derand_queue_check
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
