`verilator_config

// Package constants are shared by units that each use a few of them
lint_off -rule UNUSEDPARAM -file "*/obm_pkg.sv"
