rtl/obm_lbist_taps_pkg.sv
rtl/obm_lbist_pkg.sv
rtl/obm_lbist_cfg_if.sv
rtl/obm_lbist_ctl_if.sv
rtl/obm_lbist_seq_if.sv
rtl/obm_lbist_step_if.sv
rtl/obm_lbist_chan_if.sv
rtl/obm_lbist_mask_if.sv
rtl/obm_lbist_sig_if.sv
rtl/obm_lbist_stream_if.sv
rtl/obm_lbist_decomp.sv
rtl/obm_lbist_compact.sv
rtl/obm_lbist_seq.sv
rtl/obm_lbist_stream.sv
rtl/obm_lbist_session.sv
rtl/obm_lbist_apb.sv
rtl/obm_lbist_top.sv
