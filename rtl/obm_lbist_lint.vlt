`verilator_config

// Package constants are shared by units that each use a few of them
lint_off -rule UNUSEDPARAM -file "*/obm_lbist_pkg.sv"

// The tap tables hold 512 chains of three taps, so only the low bits of the arguments index them
lint_off -rule UNUSEDSIGNAL -file "*/obm_lbist_pkg.sv" -match "*function variable*'chain'*"
lint_off -rule UNUSEDSIGNAL -file "*/obm_lbist_pkg.sv" -match "*function variable*'k'*"

// The configuration, step and mask interfaces each hold a signal of the same name as the
// interface port that carries them
lint_off -rule VARHIDDEN -file "*/obm_lbist_cfg_if.sv" -match "*'cfg'*"
lint_off -rule VARHIDDEN -file "*/obm_lbist_step_if.sv" -match "*'step'*"
lint_off -rule VARHIDDEN -file "*/obm_lbist_mask_if.sv" -match "*'mask'*"

// The abort strobe keeps the name of its CTRL field, and no C++ is built from it by name
lint_off -rule SYMRSVDWORD -file "*/obm_lbist_ctl_if.sv" -match "*'abort'*"
