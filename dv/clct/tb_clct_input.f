+incdir+../../rtl
../../rtl/lia_common_pkg.sv
../../rtl/lia_clct_pkg.sv
../../rtl/lia_sync.sv
../../rtl/lia_tmr_copy.sv
../../rtl/lia_tmr_reg.sv
../../rtl/lia_input_automask.sv
../../rtl/lia_clct_input_sample.sv
../../rtl/lia_clct_triad.sv
../../rtl/lia_clct_input_persist.sv
../../rtl/lia_clct_input.sv
unit/tb_clct_input.sv
