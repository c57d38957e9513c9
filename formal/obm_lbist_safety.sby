[tasks]
lbist_safety prove small det
lbist_safety_pr prove small pr
lbist_safety_pdr pdr det
lbist_safety_wide prove deep wide
lbist_safety_wide_pdr pdr wide
lbist_safety_cover cover det

[options]
prove: mode prove
small: depth 8
deep: depth 20
pdr: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
det: read_slang obm_lbist_taps_pkg.sv obm_lbist_pkg.sv obm_lbist_cfg_if.sv obm_lbist_ctl_if.sv obm_lbist_seq_if.sv obm_lbist_step_if.sv obm_lbist_chan_if.sv obm_lbist_sig_if.sv obm_lbist_stream_if.sv obm_lbist_session.sv obm_lbist_seq.sv obm_lbist_safety_formal.sv --top obm_lbist_safety_formal -G DET_EN=1
pr: read_slang obm_lbist_taps_pkg.sv obm_lbist_pkg.sv obm_lbist_cfg_if.sv obm_lbist_ctl_if.sv obm_lbist_seq_if.sv obm_lbist_step_if.sv obm_lbist_chan_if.sv obm_lbist_sig_if.sv obm_lbist_stream_if.sv obm_lbist_session.sv obm_lbist_seq.sv obm_lbist_safety_formal.sv --top obm_lbist_safety_formal -G DET_EN=0
wide: read_slang obm_lbist_taps_pkg.sv obm_lbist_pkg.sv obm_lbist_cfg_if.sv obm_lbist_ctl_if.sv obm_lbist_seq_if.sv obm_lbist_step_if.sv obm_lbist_chan_if.sv obm_lbist_sig_if.sv obm_lbist_stream_if.sv obm_lbist_session.sv obm_lbist_seq.sv obm_lbist_safety_formal.sv --top obm_lbist_safety_formal -G DET_EN=1 -G DEAD_MAX=15 -G SETTLE_MAX=20 -G RESET_MAX=4 -G DIV_MAX=16 -G COUNT_MAX=5 -G INIT_MAX=15
prep -top obm_lbist_safety_formal

[files]
../rtl/obm_lbist_taps_pkg.sv
../rtl/obm_lbist_pkg.sv
../rtl/obm_lbist_cfg_if.sv
../rtl/obm_lbist_ctl_if.sv
../rtl/obm_lbist_seq_if.sv
../rtl/obm_lbist_step_if.sv
../rtl/obm_lbist_chan_if.sv
../rtl/obm_lbist_sig_if.sv
../rtl/obm_lbist_stream_if.sv
../rtl/obm_lbist_session.sv
../rtl/obm_lbist_seq.sv
obm_lbist_safety_formal.sv
