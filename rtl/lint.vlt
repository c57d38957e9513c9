`verilator_config

// Package constants are shared by units that each use a few of them
lint_off -rule UNUSEDPARAM -file "*/obm_pkg.sv"

// The member name abort is only a C++ keyword clash in generated model code
lint_off -rule SYMRSVDWORD -file "*/obm_leaf_if.sv" -match "*abort*"

// Mission bus slices are as wide as the widest array, narrower arrays leave upper bits unread
lint_off -rule UNUSEDSIGNAL -file "*/obm_top.sv" -match "*'m_addr_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/obm_top.sv" -match "*'m_wdata_i'*"

// Without the fail log its pop and overflow clear strobes have no reader
lint_off -rule UNUSEDSIGNAL -file "*/obm_res_if.sv" -match "*'overflow_clear'*"
lint_off -rule UNUSEDSIGNAL -file "*/obm_res_if.sv" -match "*'log_pop'*"
