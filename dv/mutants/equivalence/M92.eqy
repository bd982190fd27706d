# The mutated clear of the sync error flag fires once after a reset, when the flag is already clear,
# and a set in the same BX still wins. The flag only moves in phase 7, so the configuration unit is
# driven by the block's own timing unit. All other inputs are free, and the sync error flag is the
# only reader of the mutated flop (o_sync_error and the STATUS read both take it).

[gold]
read_slang -D SYNTHESIS --top lia_corr_cfg_timed rtl/lia_common_pkg.sv rtl/lia_cfg_fast_pkg.sv rtl/lia_corr_pkg.sv rtl/lia_corr_reg_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_fast_strobe.sv rtl/lia_fast.sv rtl/lia_tap.sv rtl/lia_cfg_hold.sv rtl/lia_cfg_access.sv rtl/lia_cfg_upset.sv rtl/lia_cfg_counter.sv rtl/lia_cfg_clear.sv rtl/lia_cfg_write.sv rtl/lia_cfg_fast_regs.sv rtl/lia_cfg_strobe_counters.sv rtl/lia_cfg_read_stages.sv rtl/lia_corr_cfg_flag.sv rtl/lia_corr_cfg_regs.sv rtl/lia_corr_cfg_counters.sv rtl/lia_corr_cfg_read.sv dv/mutants/equivalence/lia_corr_cfg_timed.sv rtl/lia_corr_cfg.sv
prep -top lia_corr_cfg_timed
flatten
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --top lia_corr_cfg_timed rtl/lia_common_pkg.sv rtl/lia_cfg_fast_pkg.sv rtl/lia_corr_pkg.sv rtl/lia_corr_reg_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_fast_strobe.sv rtl/lia_fast.sv rtl/lia_tap.sv rtl/lia_cfg_hold.sv rtl/lia_cfg_access.sv rtl/lia_cfg_upset.sv rtl/lia_cfg_counter.sv rtl/lia_cfg_clear.sv rtl/lia_cfg_write.sv rtl/lia_cfg_fast_regs.sv rtl/lia_cfg_strobe_counters.sv rtl/lia_cfg_read_stages.sv rtl/lia_corr_cfg_flag.sv rtl/lia_corr_cfg_regs.sv rtl/lia_corr_cfg_counters.sv rtl/lia_corr_cfg_read.sv dv/mutants/equivalence/lia_corr_cfg_timed.sv mutant/lia_corr_cfg.sv
prep -top lia_corr_cfg_timed
flatten
opt_clean -purge

# the clear request and its gathered copies differ after a reset until the next phase 7, so they are
# no match points
[match *]
gold-nomatch u_cfg.clear_sync_error_r,u_cfg.sync_clear,u_cfg.u_sync_error.pending_*,u_cfg.u_sync_error.u_pending.*
gate-nomatch u_cfg.clear_sync_error_r,u_cfg.sync_clear,u_cfg.u_sync_error.pending_*,u_cfg.u_sync_error.u_pending.*

# The phase counter and the flag are proved together, so the induction sees a phase 7 in every eight
# cycles. Both flags decode phase 7 alike, and the shared decoder keeps the name of the format error
# flag's, so it is merged too. The merged partition takes the name of the phase.
[partition *]
merge /phase|u_fast\.u_phase\..*|u_cfg\.u_sync_error\..*|u_cfg\.u_format_error\.last_phase|o_sync_error/

# Only the merged partition holds the mutated logic, and it takes a sequential proof by k-induction,
# because the sat strategy passes a flop whose reset value alone differs. The other partitions are
# the same logic on both sides and take the faster sat strategy.
[strategy sby]
use sby
depth 12
apply lia_corr_cfg_timed.phase

[strategy sat]
use sat
depth 2
noapply lia_corr_cfg_timed.phase
