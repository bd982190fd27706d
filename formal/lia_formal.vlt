`verilator_config

// the triplication and strobe filter harnesses force one copy between clock edges to model an upset
lint_off -rule MULTIDRIVEN -file "*/rtl/lia_tmr_copy.sv" -match "*copy_r*"
