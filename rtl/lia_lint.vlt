`verilator_config
// constants of the shared package are used by some units only
lint_off -rule UNUSEDPARAM -file "*/lia_pkg.sv"
