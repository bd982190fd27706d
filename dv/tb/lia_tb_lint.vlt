`verilator_config

// testbench processes update testbench state with blocking assignments, so that later statements of
// the same clock edge see the new value
lint_off -rule BLKSEQ -file "*dv/tb/*"

// testbench variables hold their declared value until the first clock edge drives them
lint_off -rule PROCASSINIT -file "*dv/tb/*"

// task outputs of the bus-functional models that a test does not need, and model fields that other
// model classes read
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/lia_ref_cfg.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/lia_ref_fast.svh"

// command bit positions kept beside the register addresses for the tests
lint_off -rule UNUSEDPARAM -file "*dv/model/lia_ref_regs.svh"

// the testbench module copies the block's outputs into the JTAG driver's fields every cycle
lint_off -rule UNDRIVEN -file "*dv/tb/lia_tb_jtag.svh"

// the upset tests force one copy of a voted register from the testbench
lint_off -rule MULTIDRIVEN -file "*rtl/lia_tmr_copy.sv" -match "*copy_r*"
