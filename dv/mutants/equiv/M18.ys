# M18 against the original scheduler domain selection

# Elaborate the original
read_slang rtl/obm_pkg.sv rtl/obm_sched_min.sv rtl/obm_sched_select.sv --top obm_sched_select
prep -top obm_sched_select
flatten
memory_map
opt_clean
rename obm_sched_select gold
design -stash gold

# Elaborate the mutant
read_slang rtl/obm_pkg.sv rtl/obm_sched_min.sv mutant/obm_sched_select.sv --top obm_sched_select
prep -top obm_sched_select
flatten
memory_map
opt_clean

# Let every undefined bit of the mutant take any value in every cycle, so an X in the
# mutant cannot match the original by accident
setundef -anyseq
rename obm_sched_select gate
design -stash gate

# Match every net of the same name, registers included
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
select -assert-min 1 t:$equiv

# Prove each match from its own cone, stepping back through registers. A proof of every
# match holds for every state in which the two copies hold equal registers, so from the
# first reset on. Induction is left out, because equiv_induct never checks its base case.
equiv_simple
equiv_status -assert
