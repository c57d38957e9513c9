# Repair block software register header against the specification

TESTS += repair_header
test-repair_header: dv/repair_header/obm_repair_regs_check.c sw/obm_repair_regs.h
	@mkdir -p $(BUILD)/repair_header
	@echo "run: repair_header"
	@gcc -std=c99 -O1 -Wall -Wextra -Werror -Isw -o $(BUILD)/repair_header/obm_repair_regs_check \
	  dv/repair_header/obm_repair_regs_check.c
	@$(BUILD)/repair_header/obm_repair_regs_check 2>&1 | tee $(BUILD)/repair_header/run.log
	@grep -q "^TEST PASSED" $(BUILD)/repair_header/run.log || { echo "FAILED: repair_header"; exit 1; }
