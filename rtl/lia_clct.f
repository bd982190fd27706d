+incdir+.
lia_common_pkg.sv
lia_cfg_fast_pkg.sv
lia_clct_pkg.sv
lia_clct_reg_pkg.sv
lia_sync.sv
lia_tmr_copy.sv
lia_tmr_reg.sv
lia_fast_strobe.sv
lia_fast.sv
lia_input_automask.sv
lia_clct_input_sample.sv
lia_clct_triad.sv
lia_clct_input_persist.sv
lia_clct_input.sv
lia_clct_pattern_count.sv
lia_clct_pattern_best.sv
lia_clct_pattern_drift.sv
lia_clct_pattern.sv
lia_ghost.sv
lia_best_two.sv
lia_clct_ghost_sort.sv
lia_tap.sv
lia_cfg_hold.sv
lia_cfg_access.sv
lia_cfg_upset.sv
lia_cfg_counter.sv
lia_cfg_clear.sv
lia_cfg_write.sv
lia_cfg_fast_regs.sv
lia_cfg_strobe_counters.sv
lia_cfg_read_stages.sv
lia_clct_cfg_regs.sv
lia_clct_cfg_counters.sv
lia_clct_cfg_read.sv
lia_clct_cfg.sv
lia_clct.sv
