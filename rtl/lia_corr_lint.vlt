`verilator_config
// constants of the shared packages are used by some units only
lint_off -rule UNUSEDPARAM -file "*/lia_common_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lia_corr_pkg.sv"
