`verilator_config

// Package constants are shared by units that each use a few of them
lint_off -rule UNUSEDPARAM -file "*/obm_repair_pkg.sv"

// Each geometry helper reads only the fields of an entry that its formula needs
lint_off -rule UNUSEDSIGNAL -file "*/obm_repair_pkg.sv" -match "*function variable*'geom'*"

// The fuse controller returns the raw word and its correction flag with every read, and the
// loader needs only the corrected record
lint_off -rule UNUSEDSIGNAL -file "*/obm_repair_fuse_if.sv" -match "*'corrected'*"
lint_off -rule UNUSEDSIGNAL -file "*/obm_repair_fuse_if.sv" -match "*'raw'*"
