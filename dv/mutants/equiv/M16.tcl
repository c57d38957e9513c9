# M16 against the original lowest set bit

# Check every array count the project builds, plus the smallest trees
foreach width {1 2 3 4 5 6 16 128} {
  yosys log "M16 at WIDTH=$width"
  yosys design -reset

  # Elaborate the original and the mutant
  yosys read_slang rtl/obm_sched_first.sv --top obm_sched_first -G WIDTH=$width
  yosys prep -top obm_sched_first
  yosys rename obm_sched_first gold
  yosys design -stash gold
  yosys read_slang mutant/obm_sched_first.sv --top obm_sched_first -G WIDTH=$width
  yosys prep -top obm_sched_first
  yosys rename obm_sched_first gate
  yosys design -stash gate

  # Compare the outputs only, because the extra iteration writes tree entries no output reads
  yosys design -copy-from gold -as gold gold
  yosys design -copy-from gate -as gate gate
  yosys miter -equiv -flatten -make_assert gold gate miter
  yosys hierarchy -top miter

  # Prove by induction, which is complete here because the module holds no state
  yosys sat -verify -tempinduct -prove-asserts -set-def-inputs miter
}
