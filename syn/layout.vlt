`verilator_config
// The node scheduler's package constants are unused in the tops without it.
lint_off -rule UNUSEDPARAM -file "*tu_node_pkg.sv"
