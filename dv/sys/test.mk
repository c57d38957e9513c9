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
TESTS += $(1)
test-$(1): $(BUILD)/sys_regs/Vobm_sys_tb
	@mkdir -p $(BUILD)/$(1)
	@echo "run: $(1)"
	@$(BUILD)/sys_regs/Vobm_sys_tb +verilator+rand+reset+2 $(2) 2>&1 | tee $(BUILD)/$(1)/run.log
	@grep -q "^TEST PASSED" $(BUILD)/$(1)/run.log || { echo "FAILED: $(1)"; exit 1; }
endef

$(eval $(call obm_sys_run,sys_collide,$(SYS_RUN) +test=collide +watchdog=400000))
$(eval $(call obm_sys_run,sys_sched,$(SYS_RUN) +test=sched +watchdog=1000000))
$(eval $(call obm_sys_run,sys_mission,$(SYS_RUN) +test=mission +watchdog=1000000))
$(eval $(call obm_sys_run,sys_fair_w8,$(SYS_RUN) +test=fair_w8 +watchdog=2200000))
$(eval $(call obm_sys_run,sys_fair_mix1,$(SYS_RUN) +test=fair_mix1 +watchdog=2200000))
$(eval $(call obm_sys_run,sys_fair_mix2,$(SYS_RUN) +test=fair_mix2 +watchdog=2200000))

# Software register header against the specification
TESTS += sys_header
test-sys_header: dv/sys/obm_regs_check.c sw/obm_regs.h
	@mkdir -p $(BUILD)/sys_header
	@echo "run: sys_header"
	@gcc -std=c99 -O1 -Wall -Wextra -Werror -Isw -o $(BUILD)/sys_header/obm_regs_check dv/sys/obm_regs_check.c
	@$(BUILD)/sys_header/obm_regs_check 2>&1 | tee $(BUILD)/sys_header/run.log
	@grep -q "^TEST PASSED" $(BUILD)/sys_header/run.log || { echo "FAILED: sys_header"; exit 1; }
