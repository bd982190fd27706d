# The read wait flag of the TAP is read only by the assertion a_read_before_capture, which the
# equivalence run leaves out, so no output of the TAP reads the mutated flop.

[gold]
read_slang -D SYNTHESIS --top lia_tap rtl/lia_common_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_tap.sv
prep -top lia_tap
flatten
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --top lia_tap rtl/lia_common_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv mutant/lia_tap.sv
prep -top lia_tap
flatten
opt_clean -purge

# sequential proof by k-induction for every partition, because the sat strategy passes a flop whose
# reset value alone differs
[strategy sby]
use sby
depth 4
