# Coverage of the RTL over the tests that build it

COVERAGE_BUILD := build/coverage
COVERAGE_PATTERNS := wrapper tile_% signature net_% sched regs% sys_% top_%

# Leave out tests that build no RTL, and the fairness runs and larger tree sizes, which
# reach no line, branch or cover point that the other tests miss but take half the time
COVERAGE_SKIP := sys_header top_model sys_fair_% net_n1 net_n16 net_n128 net_n5_r2

COVERAGE_TESTS = $(filter-out $(COVERAGE_SKIP),$(filter $(COVERAGE_PATTERNS),$(TESTS)))
COVERAGE_VL_FLAGS = $(VL_FLAGS) --coverage-line --coverage-user dv/coverage/obm_cover.vlt \
                    dv/coverage/obm_cover.sv

.PHONY: coverage
coverage: tools-check
	@python3 scripts/coverage.py --build $(COVERAGE_BUILD) --jobs $(JOBS) \
	  --vl-flags "$(COVERAGE_VL_FLAGS)" --exclusions dv/coverage/exclusions.txt \
	  --cover dv/coverage/obm_cover.sv --target 90 $(COVERAGE_TESTS)
