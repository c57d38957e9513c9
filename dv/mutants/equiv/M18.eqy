# M18 against the original scheduler domain selection
[gold]
read_slang rtl/obm_pkg.sv rtl/obm_sched_min.sv rtl/obm_sched_select.sv --top obm_sched_select
prep -top obm_sched_select
flatten
memory_map
opt_clean

[gate]
read_slang rtl/obm_pkg.sv rtl/obm_sched_min.sv mutant/obm_sched_select.sv --top obm_sched_select
prep -top obm_sched_select
flatten
memory_map
opt_clean

[options]
splitnets off

[strategy sat]
use sat
depth 1
