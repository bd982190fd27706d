+incdir+../../rtl
../../rtl/lia_common_pkg.sv
../../rtl/lia_corr_pkg.sv
../../rtl/lia_sync.sv
../../rtl/lia_corr_history.sv
../../rtl/lia_corr_capture.sv
../../rtl/lia_corr_check.sv
../../rtl/lia_corr_delay.sv
../../rtl/lia_corr_input.sv
unit/tb_corr_input.sv
