+incdir+../rtl
../rtl/lia_common_pkg.sv
../rtl/lia_cfg_fast_pkg.sv
../rtl/lia_pkg.sv
../rtl/lia_reg_pkg.sv
../rtl/lia_clct_pkg.sv
../rtl/lia_clct_reg_pkg.sv
../rtl/lia_corr_pkg.sv
../rtl/lia_corr_reg_pkg.sv
../rtl/lia_sync.sv
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_ram_sp_flops.sv
../rtl/lia_ram_sp.sv
../rtl/lia_fast_strobe.sv
../rtl/lia_fast.sv
../rtl/lia_input_front.sv
../rtl/lia_input_inject.sv
../rtl/lia_input_automask.sv
../rtl/lia_input_capture.sv
../rtl/lia_input.sv
../rtl/lia_pattern_count.sv
../rtl/lia_pattern_pretrig.sv
../rtl/lia_pattern.sv
../rtl/lia_ghost.sv
../rtl/lia_best_two.sv
../rtl/lia_sort.sv
../rtl/lia_ghost_sort.sv
../rtl/lia_ring.sv
../rtl/lia_match_copy.sv
../rtl/lia_derand_bins.sv
../rtl/lia_derand_queue.sv
../rtl/lia_match.sv
../rtl/lia_crc32.sv
../rtl/lia_readout_link.sv
../rtl/lia_readout_frames.sv
../rtl/lia_readout.sv
../rtl/lia_tap.sv
../rtl/lia_cfg_hold.sv
../rtl/lia_cfg_access.sv
../rtl/lia_cfg_upset.sv
../rtl/lia_cfg_regs.sv
../rtl/lia_cfg_counter.sv
../rtl/lia_cfg_clear.sv
../rtl/lia_cfg_counters.sv
../rtl/lia_cfg_read.sv
../rtl/lia_spy.sv
../rtl/lia_cfg.sv
../rtl/lia_alct.sv
../rtl/lia_clct_input_sample.sv
../rtl/lia_clct_triad.sv
../rtl/lia_clct_input_persist.sv
../rtl/lia_clct_input.sv
../rtl/lia_clct_pattern_count.sv
../rtl/lia_clct_pattern_best.sv
../rtl/lia_clct_pattern_drift.sv
../rtl/lia_clct_pattern.sv
../rtl/lia_clct_ghost_sort.sv
../rtl/lia_cfg_write.sv
../rtl/lia_cfg_fast_regs.sv
../rtl/lia_cfg_strobe_counters.sv
../rtl/lia_cfg_read_stages.sv
../rtl/lia_clct_cfg_regs.sv
../rtl/lia_clct_cfg_counters.sv
../rtl/lia_clct_cfg_read.sv
../rtl/lia_clct_cfg.sv
../rtl/lia_clct.sv
../rtl/lia_corr_history.sv
../rtl/lia_corr_capture.sv
../rtl/lia_corr_check.sv
../rtl/lia_corr_delay.sv
../rtl/lia_corr_input.sv
../rtl/lia_corr_match.sv
../rtl/lia_corr_merge.sv
../rtl/lia_corr_cfg_flag.sv
../rtl/lia_corr_cfg_regs.sv
../rtl/lia_corr_cfg_counters.sv
../rtl/lia_corr_cfg_read.sv
../rtl/lia_corr_cfg.sv
../rtl/lia_corr.sv
+incdir+model
+incdir+tb
+incdir+clct/tb
+incdir+clct/model
+incdir+corr/tb
+incdir+corr/model
+incdir+chamber
common/lia_ref_fast_pkg.sv
model/lia_ref_pkg.sv
clct/model/lia_clct_ref_pkg.sv
corr/model/lia_corr_ref_pkg.sv
tb/lia_tb_pkg.sv
clct/tb/lia_clct_tb_pkg.sv
corr/tb/lia_corr_tb_pkg.sv
tb/lia_tb_link_sink.sv
tb/lia_tb_scoreboard.sv
chamber/lia_tb_chamber_blocks.sv
chamber/tb_chamber.sv
