# Logic BIST probe runs: register timing and access rules, limits of the configuration check
# and of the fields, starts and aborts at the edges of a session, records mixing masks with the
# static MASK and bits the block ignores, compares that meet a stop, and a deterministic session
# after an interrupted one

$(eval $(call obm_lbist_run,p_done_read,lbist,170,p_done_read,100000))
$(eval $(call obm_lbist_run,p_pslverr,lbist,171,p_pslverr,100000))
$(eval $(call obm_lbist_run,p_c1_pslverr,lbist_c1,172,p_pslverr,100000))
$(eval $(call obm_lbist_run,p_c512_pslverr,lbist_c512,173,p_pslverr,100000))
$(eval $(call obm_lbist_run,p_busy_writes,lbist,174,p_busy_writes,100000))
$(eval $(call obm_lbist_run,p_strobes,lbist,175,p_strobes,100000))
$(eval $(call obm_lbist_run,p_c1_strobes,lbist_c1,176,p_strobes,100000))
$(eval $(call obm_lbist_run,p_cfg_limits,lbist,177,p_cfg_limits,100000))
$(eval $(call obm_lbist_run,p_c1_cfg_limits,lbist_c1,178,p_cfg_limits,100000))
$(eval $(call obm_lbist_run,p_c512_cfg_limits,lbist_c512,179,p_cfg_limits,100000))
$(eval $(call obm_lbist_run,p_c1_cfg_check,lbist_c1,180,cfg_check,200000))
$(eval $(call obm_lbist_run,p_c512_cfg_check,lbist_c512,181,cfg_check,200000))
$(eval $(call obm_lbist_run,p_back_to_back,lbist,182,p_back_to_back,100000))
$(eval $(call obm_lbist_run,p_field_limits,lbist,183,p_field_limits,100000))
$(eval $(call obm_lbist_run,p_sig16,lbist_c512,184,p_sig16,100000))
$(eval $(call obm_lbist_run,p_record_bits,lbist,185,p_record_bits,100000))
$(eval $(call obm_lbist_run,p_c1_record_bits,lbist_c1,190,p_record_bits,100000))
$(eval $(call obm_lbist_run,p_compare_meets,lbist,191,p_compare_meets,100000))
$(eval $(call obm_lbist_run,p_det_after_stop,lbist,192,p_det_after_stop,100000))

# Timeouts disabled past 2^16 cycles and at their maximum: about 70,000 cycles each
$(eval $(call obm_lbist_run,p_ack_zero,lbist,186,p_ack_zero,100000))
$(eval $(call obm_lbist_run,p_ack_max,lbist,187,p_ack_max,100000))
$(eval $(call obm_lbist_run,p_stream_zero,lbist,188,p_stream_zero,100000))
$(eval $(call obm_lbist_run,p_stream_max,lbist,189,p_stream_max,100000))
$(eval $(call obm_lbist_run,p_core_capture,lbist,193,p_core_capture,1000))
