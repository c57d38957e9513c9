# M50 against the original compactor, inside the logic BIST top at 100 chains on a 32-bit MISR,
# where the XOR groups have four rows and the last row is padded

# Elaborate the original
read_slang rtl/obm_lbist_taps_pkg.sv rtl/obm_lbist_pkg.sv rtl/obm_lbist_cfg_if.sv rtl/obm_lbist_ctl_if.sv rtl/obm_lbist_seq_if.sv rtl/obm_lbist_step_if.sv rtl/obm_lbist_chan_if.sv rtl/obm_lbist_mask_if.sv rtl/obm_lbist_sig_if.sv rtl/obm_lbist_stream_if.sv rtl/obm_lbist_decomp.sv rtl/obm_lbist_compact.sv rtl/obm_lbist_seq.sv rtl/obm_lbist_stream.sv rtl/obm_lbist_session.sv rtl/obm_lbist_apb.sv rtl/obm_lbist_top.sv --top obm_lbist_top -G NUM_CHAINS=100 -G MISR_W=32 -G RING_W=32
prep -top obm_lbist_top
flatten
memory_map
opt_clean
setundef -zero
rename obm_lbist_top gold
design -stash gold

# Elaborate the mutant, whose extra row indexes past both arrays. slang calls that an error
# and Verilator a warning, and both drop the out-of-range bits, so it is read as a warning.
read_slang rtl/obm_lbist_taps_pkg.sv rtl/obm_lbist_pkg.sv rtl/obm_lbist_cfg_if.sv rtl/obm_lbist_ctl_if.sv rtl/obm_lbist_seq_if.sv rtl/obm_lbist_step_if.sv rtl/obm_lbist_chan_if.sv rtl/obm_lbist_mask_if.sv rtl/obm_lbist_sig_if.sv rtl/obm_lbist_stream_if.sv rtl/obm_lbist_decomp.sv mutant/obm_lbist_compact.sv rtl/obm_lbist_seq.sv rtl/obm_lbist_stream.sv rtl/obm_lbist_session.sv rtl/obm_lbist_apb.sv rtl/obm_lbist_top.sv --top obm_lbist_top -G NUM_CHAINS=100 -G MISR_W=32 -G RING_W=32 -Wno-index-oob
prep -top obm_lbist_top
flatten
memory_map
opt_clean

# Let every undefined bit of the mutant's compactor take any value in every cycle, so an X
# there cannot match the original by accident. Undefined bits elsewhere, such as the register
# file's mask words above NUM_CHAINS, drive no output and are tied to zero in both copies.
setundef -anyseq w:u_compact.*
setundef -zero
rename obm_lbist_top gate
design -stash gate

# Match every net of the same name, registers included
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
select -assert-min 1 t:$equiv

# Prove each match from its own cone, stepping back through registers. Induction is left
# out, because equiv_induct never checks its base case.
equiv_simple
equiv_status -assert
