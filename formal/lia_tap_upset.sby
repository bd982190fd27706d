[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DTAP_UPSETS lia_common_pkg.sv lia_cfg_fast_pkg.sv lia_pkg.sv lia_reg_pkg.sv lia_sync.sv lia_tmr_copy.sv lia_tmr_reg.sv lia_tap.sv lia_tap_check.sv --top lia_tap_check
prep -flatten -top lia_tap_check
abstract -state -enable upset_tck_a w:u_dut.u_tck.u_copy_a.copy_r
abstract -state -enable upset_tck_b w:u_dut.u_tck.u_copy_b.copy_r
abstract -state -enable upset_tck_c w:u_dut.u_tck.u_copy_c.copy_r
abstract -state -enable upset_state_a w:u_dut.u_state.u_copy_a.copy_r
abstract -state -enable upset_state_b w:u_dut.u_state.u_copy_b.copy_r
abstract -state -enable upset_state_c w:u_dut.u_state.u_copy_c.copy_r
abstract -state -enable upset_ir_a w:u_dut.u_ir.u_copy_a.copy_r
abstract -state -enable upset_ir_b w:u_dut.u_ir.u_copy_b.copy_r
abstract -state -enable upset_ir_c w:u_dut.u_ir.u_copy_c.copy_r
abstract -state -enable upset_count_a w:u_dut.u_shift_count.u_copy_a.copy_r
abstract -state -enable upset_count_b w:u_dut.u_shift_count.u_copy_b.copy_r
abstract -state -enable upset_count_c w:u_dut.u_shift_count.u_copy_c.copy_r
abstract -state -enable upset_address_a w:u_dut.u_address.u_copy_a.copy_r
abstract -state -enable upset_address_b w:u_dut.u_address.u_copy_b.copy_r
abstract -state -enable upset_address_c w:u_dut.u_address.u_copy_c.copy_r
abstract -state -enable upset_ir_shift_a w:u_dut.u_ir_shift.u_copy_a.copy_r
abstract -state -enable upset_ir_shift_b w:u_dut.u_ir_shift.u_copy_b.copy_r
abstract -state -enable upset_ir_shift_c w:u_dut.u_ir_shift.u_copy_c.copy_r
# ? stands for the brackets of the generate index
abstract -state -enable upset_sync_a w:u_dut.g_sync_copy?0?.u_sync.meta_r w:u_dut.g_sync_copy?0?.u_sync.sync_r
abstract -state -enable upset_sync_b w:u_dut.g_sync_copy?1?.u_sync.meta_r w:u_dut.g_sync_copy?1?.u_sync.sync_r
abstract -state -enable upset_sync_c w:u_dut.g_sync_copy?2?.u_sync.meta_r w:u_dut.g_sync_copy?2?.u_sync.sync_r

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_cfg_fast_pkg.sv
../rtl/lia_pkg.sv
../rtl/lia_reg_pkg.sv
../rtl/lia_sync.sv
../rtl/lia_tmr_copy.sv
../rtl/lia_tmr_reg.sv
../rtl/lia_tap.sv
lia_tap_check.sv
