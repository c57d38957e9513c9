# Logic BIST target runs on the binaries of dv/lbist/test.mk: session cycles, stream rate,
# pattern encoding, fault detection, unknown masking and stuck-at coverage

# $(1) run name after lbist_, which is also its test name, $(2) build, $(3) seed, $(4) watchdog
# in cycles
obm_lbist_target = $(call obm_lbist_run,$(1),$(2),$(3),$(1),$(4))

$(eval $(call obm_lbist_target,t_period,lbist,201,200000))
$(eval $(call obm_lbist_target,t_rate,lbist,202,100000))
$(eval $(call obm_lbist_target,t_rate512,lbist_c512,203,100000))
$(eval $(call obm_lbist_target,t_encode,lbist,204,200000))
$(eval $(call obm_lbist_target,t_detect,lbist,205,1000000))
$(eval $(call obm_lbist_target,t_clean1,lbist,206,200000))
$(eval $(call obm_lbist_target,t_clean2,lbist,207,200000))
$(eval $(call obm_lbist_target,t_unmasked,lbist,208,50000))
$(eval $(call obm_lbist_target,t_coverage,lbist,209,200000))
