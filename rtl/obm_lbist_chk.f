rtl/obm_lbist_decomp_chk.sv
rtl/obm_lbist_compact_chk.sv
rtl/obm_lbist_seq_chk.sv
rtl/obm_lbist_stream_chk.sv
rtl/obm_lbist_session_chk.sv
rtl/obm_lbist_apb_chk.sv
rtl/obm_lbist_top_chk.sv
