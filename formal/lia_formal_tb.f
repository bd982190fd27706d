../rtl/lia_common_pkg.sv
../rtl/lia_cfg_fast_pkg.sv
../rtl/lia_pkg.sv
../rtl/lia_reg_pkg.sv
../rtl/lia_clct_pkg.sv
../rtl/lia_sync.sv
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_fast_strobe.sv
../rtl/lia_crc32.sv
../rtl/lia_readout_link.sv
../rtl/lia_match_copy.sv
../rtl/lia_derand_queue.sv
../rtl/lia_tap.sv
../rtl/lia_input_automask.sv
../rtl/lia_clct_input_sample.sv
../rtl/lia_clct_triad.sv
../rtl/lia_clct_input_persist.sv
../rtl/lia_clct_input.sv
../rtl/lia_clct_pattern_drift.sv
lia_tmr_reg_check.sv
lia_fast_strobe_check.sv
lia_readout_link_check.sv
lia_derand_queue_check.sv
lia_tap_check.sv
lia_clct_triad_ref.sv
lia_clct_triad_check.sv
lia_clct_drift_check.sv
lia_clct_input_check.sv
lia_formal_tb.sv
