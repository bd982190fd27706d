`verilator_config

// the triplication, strobe filter and TAP harnesses force one copy between clock edges to model an upset
lint_off -rule MULTIDRIVEN -file "*/rtl/lia_tmr_copy.sv" -match "*copy_r*"
lint_off -rule MULTIDRIVEN -file "*/rtl/lia_sync.sv" -match "*_r*"
