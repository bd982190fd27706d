+incdir+.
lia_common_pkg.sv
lia_cfg_fast_pkg.sv
lia_pkg.sv
lia_reg_pkg.sv
lia_sync.sv
lia_tmr_copy.sv
lia_tmr_reg.sv
lia_ram_sp_flops.sv
lia_ram_sp.sv
lia_fast_strobe.sv
lia_fast.sv
lia_input_front.sv
lia_input_inject.sv
lia_input_automask.sv
lia_input_capture.sv
lia_input.sv
lia_pattern_count.sv
lia_pattern_pretrig.sv
lia_pattern.sv
lia_ghost.sv
lia_best_two.sv
lia_sort.sv
lia_ghost_sort.sv
lia_ring.sv
lia_match_copy.sv
lia_derand_bins.sv
lia_derand_queue.sv
lia_match.sv
lia_crc32.sv
lia_readout_link.sv
lia_readout_frames.sv
lia_readout.sv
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
lia_cfg_regs.sv
lia_cfg_counters.sv
lia_cfg_read.sv
lia_spy.sv
lia_cfg.sv
lia_alct.sv
