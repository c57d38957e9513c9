`verilator_config

// Count the RTL alone, which also keeps the testbench builds small
coverage_off -file "dv/*"
coverage_off -file "*_chk.sv"

// The cover modules share one file with their bind statements
lint_off -rule DECLFILENAME -file "*/obm_cover.sv"
