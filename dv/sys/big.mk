# Full-size tests of disables, status registers and mission resets on the 128-array build

$(eval $(call obm_sys128_run,sys128_disable,$(SYS_RUN) +test=disable_all +watchdog=80000))
$(eval $(call obm_sys128_run,sys128_status,$(SYS_RUN) +test=status_all +watchdog=120000))
$(eval $(call obm_sys128_run,sys128_mreset,$(SYS_RUN) +test=mreset_one +watchdog=80000))
