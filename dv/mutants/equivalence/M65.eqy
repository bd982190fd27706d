# The stability flag is read by the format check in phase 3 only, after its first reload in phase 2.
# Both input units are driven by the block's own timing unit, whose phase restarts at 0 with the
# same reset, so the proof holds for the phases the block can produce. All other inputs are free.

[gold]
read_slang -D SYNTHESIS --top lia_corr_input_timed rtl/lia_common_pkg.sv rtl/lia_cfg_fast_pkg.sv rtl/lia_corr_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_fast_strobe.sv rtl/lia_fast.sv rtl/lia_corr_check.sv rtl/lia_corr_delay.sv rtl/lia_corr_input.sv dv/mutants/equivalence/lia_corr_input_timed.sv rtl/lia_corr_capture.sv
prep -top lia_corr_input_timed
flatten
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --top lia_corr_input_timed rtl/lia_common_pkg.sv rtl/lia_cfg_fast_pkg.sv rtl/lia_corr_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_fast_strobe.sv rtl/lia_fast.sv rtl/lia_corr_check.sv rtl/lia_corr_delay.sv rtl/lia_corr_input.sv dv/mutants/equivalence/lia_corr_input_timed.sv mutant/lia_corr_capture.sv
prep -top lia_corr_input_timed
flatten
opt_clean -purge

# the mutated flag differs after a reset, so it is no match point
[match *]
gold-nomatch u_alct_input.capture_error,u_clct_input.capture_error
gate-nomatch u_alct_input.capture_error,u_clct_input.capture_error

# the phase counter and the flags that read it are proved together, so the induction sees the phase
# step from 2 to 3
[partition *]
merge /phase|u_fast\.u_phase\..*|u_(alct|clct)_input\.u_check\.capture_error_r/

# sequential proof by k-induction, because the sat strategy passes a flop whose reset value alone
# differs
[strategy sby]
use sby
depth 6
