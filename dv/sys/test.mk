# System tests of obm_top: registers, scheduler, mission path, progress and fairness

SYS_FILES := -Idv/common -Idv/sys -f $(RTL_F) dv/common/obm_tb_pkg.sv dv/common/obm_sram_1rw.sv \
             dv/sys/obm_sys_pkg.sv dv/sys/obm_sys_agent.sv dv/sys/obm_sys_tb.sv
SYS_RUN   := +verilator+seed+7 +seed=7

# One build per configuration, the first test of each builds it
$(eval $(call obm_test,sys_regs,obm_sys_tb,$(SYS_FILES) -GBUILD=0,$(SYS_RUN) +test=regs +watchdog=400000))
$(eval $(call obm_test,sys_progress,obm_sys_tb,$(SYS_FILES) -GBUILD=1,$(SYS_RUN) +test=progress +watchdog=2000000))
$(eval $(call obm_test,sys_options,obm_sys_tb,$(SYS_FILES) -GBUILD=2 -GEXTENDED_EN=0 -GFORCED_SLOT_EN=0 -GFAIL_LOG_EN=0,$(SYS_RUN) +test=options +watchdog=200000))

# Further tests on the main build's binary
# $(1) name, $(2) run arguments
define obm_sys_run
$(call obm_run,$(1),$(BUILD)/sys_regs/Vobm_sys_tb,$(2))
endef

$(eval $(call obm_sys_run,sys_collide,$(SYS_RUN) +test=collide +watchdog=400000))
$(eval $(call obm_sys_run,sys_sched,$(SYS_RUN) +test=sched +watchdog=1000000))
$(eval $(call obm_sys_run,sys_mission,$(SYS_RUN) +test=mission +watchdog=1000000))
$(eval $(call obm_sys_run,sys_fair_w8,$(SYS_RUN) +test=fair_w8 +watchdog=2200000))
$(eval $(call obm_sys_run,sys_fair_mix1,$(SYS_RUN) +test=fair_mix1 +watchdog=2200000))
$(eval $(call obm_sys_run,sys_fair_mix2,$(SYS_RUN) +test=fair_mix2 +watchdog=2200000))

# Full build of 128 arrays, radix 4, and its further tests. Its per-cycle code stays at
# -O1: at -O2 the build took about 700 more CPU seconds and a 40,000-cycle window ran no
# faster side by side.
$(eval $(call obm_test,sys128,obm_sys_tb,$(SYS_FILES) -GBUILD=3,$(SYS_RUN) +test=fair_cap1 +watchdog=2000000))

# $(1) name, $(2) run arguments
define obm_sys128_run
$(call obm_run,$(1),$(BUILD)/sys128/Vobm_sys_tb,$(2))
endef

$(eval $(call obm_sys128_run,sys128_fair_cap4,$(SYS_RUN) +test=fair_cap4 +watchdog=2300000))
$(eval $(call obm_sys128_run,sys128_fair_cap16,$(SYS_RUN) +test=fair_cap16 +watchdog=2300000))
$(eval $(call obm_sys128_run,sys128_fair_short,$(SYS_RUN) +test=fair_cap4 +window=400000 +watchdog=700000))

# The two 2,000,000-cycle runs take about 20 minutes each, so they leave make test for make
# regress, and the 400,000-cycle run at cap 4 stays in its place
REGRESS_TESTS += sys128_fair_cap4 sys128_fair_cap16
TESTS         := $(filter-out $(REGRESS_TESTS),$(TESTS))
$(eval $(call obm_sys128_run,sys128_restore,$(SYS_RUN) +test=restore16 +watchdog=200000))

# Radix 2 and 8 at 128 arrays, one build and one short test each
$(eval $(call obm_test,sys128_r2,obm_sys_tb,$(SYS_FILES) -GBUILD=4,$(SYS_RUN) +test=radix +watchdog=300000))
$(eval $(call obm_test,sys128_r8,obm_sys_tb,$(SYS_FILES) -GBUILD=5,$(SYS_RUN) +test=radix +watchdog=300000))

-include dv/sys/big.mk

# Software register header against the specification
TESTS += sys_header
test-sys_header: dv/sys/obm_regs_check.c sw/obm_regs.h
	@mkdir -p $(BUILD)/sys_header
	@echo "run: sys_header"
	@gcc -std=c99 -O1 -Wall -Wextra -Werror -Isw -o $(BUILD)/sys_header/obm_regs_check dv/sys/obm_regs_check.c
	@$(BUILD)/sys_header/obm_regs_check 2>&1 | tee $(BUILD)/sys_header/run.log
	@grep -q "^TEST PASSED" $(BUILD)/sys_header/run.log || { echo "FAILED: sys_header"; exit 1; }
