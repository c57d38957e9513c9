# Register header and controller register tests

TESTS += header

test-header:
	@mkdir -p $(BUILD)/header
	@echo "build: header"
	@gcc -Wall -Wextra -Werror -std=c99 -pedantic -Isw dv/regs/header_check.c -o $(BUILD)/header/header_check
	@echo "run: header"
	@$(BUILD)/header/header_check | tee $(BUILD)/header/run.log
	@grep -q "^TEST PASSED" $(BUILD)/header/run.log || { echo "FAILED: header"; exit 1; }

REGS_FILES := -f rtl/obm.f -f rtl/obm_ram_generic.f -Idv/common -Idv/regs dv/common/obm_tb_pkg.sv \
              dv/regs/obm_regs_tb.sv

$(eval $(call obm_test,regs,obm_regs_tb,$(REGS_FILES),))
$(eval $(call obm_test,regs_nolog,obm_regs_tb,$(REGS_FILES) -GFAIL_LOG_EN=0,))
$(eval $(call obm_test,regs_min,obm_regs_tb,$(REGS_FILES) -GEXTENDED_EN=0 -GFORCED_SLOT_EN=0 -GFAIL_LOG_EN=0,))
