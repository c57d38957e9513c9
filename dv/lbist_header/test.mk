# Logic BIST block software register header against the specification

TESTS += lbist_header
test-lbist_header: dv/lbist_header/obm_lbist_regs_check.c sw/obm_lbist_regs.h
	@mkdir -p $(BUILD)/lbist_header
	@echo "run: lbist_header"
	@gcc -std=c99 -O1 -Wall -Wextra -Werror -Isw -o $(BUILD)/lbist_header/obm_lbist_regs_check \
	  dv/lbist_header/obm_lbist_regs_check.c
	@$(BUILD)/lbist_header/obm_lbist_regs_check 2>&1 | tee $(BUILD)/lbist_header/run.log
	@grep -q "^TEST PASSED" $(BUILD)/lbist_header/run.log || { echo "FAILED: lbist_header"; exit 1; }
