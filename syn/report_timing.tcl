# Timing summary of an Osier-MBIST netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(OBM_DESIGN) $::env(OBM_DESIGN_SDC)

set placed [expr {[info exists ::env(OBM_PLACED)] && $::env(OBM_PLACED)}]

# Reset nets are buffered only at placement, so before it only data pins are timed
set resets {bist_rst_ni mission_rst_ni*}
if { [info exists ::env(OBM_RESETS)] } {
  set resets $::env(OBM_RESETS)
}
if { !$placed } {
  puts "obm: resets not timed before placement"
  set_false_path -from [get_ports $resets]
}

# Path groups, disjoint, with the macros counted as registers
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
group_path -name in2out -from $inputs -to $outputs
group_path -name in2reg -from $inputs -to $capture
group_path -name reg2out -from $launch -to $outputs
group_path -name reg2reg -from $launch -to $capture

# Worst slack per group at each corner
foreach corner {WC BC} delay {max min} check {setup hold} {
  puts "obm: worst $check paths per group at corner $corner"
  report_checks -path_delay $delay -corner $corner -group_path_count 5 \
    -endpoint_path_count 1 -format end
}
report_worst_slack -max
report_worst_slack -min
report_tns -max
report_tns -min

# Worst path of each group in full
puts "obm: worst setup path per group at corner WC"
report_checks -path_delay max -corner WC -group_path_count 1 -fields {fanout cap slew} \
  -digits 1
