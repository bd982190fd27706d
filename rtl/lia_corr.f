+incdir+.
lia_common_pkg.sv
lia_cfg_fast_pkg.sv
lia_corr_pkg.sv
lia_corr_reg_pkg.sv
lia_sync.sv
lia_tmr_copy.sv
lia_tmr_reg.sv
lia_fast_strobe.sv
lia_fast.sv
lia_corr_history.sv
lia_corr_capture.sv
lia_corr_check.sv
lia_corr_delay.sv
lia_corr_input.sv
lia_corr_match.sv
lia_corr_merge.sv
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
lia_corr_cfg_flag.sv
lia_corr_cfg_regs.sv
lia_corr_cfg_counters.sv
lia_corr_cfg_read.sv
lia_corr_cfg.sv
lia_corr.sv
