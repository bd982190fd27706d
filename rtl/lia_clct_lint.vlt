`verilator_config
// constants of the shared packages are used by some units only
lint_off -rule UNUSEDPARAM -file "*/lia_common_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lia_clct_pkg.sv"
// the pattern finder takes the pattern and trigger fields of the configuration record and the low
// BX counter bits of the BX record
lint_off -rule UNUSEDSIGNAL -file "*/lia_clct_pattern.sv" -match "*i_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*/lia_clct_pattern.sv" -match "*i_bx_rec*"
