# Osier-MBIST build and test

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
export TMPDIR ?= /tmp

# Cache the compiled model code when ccache is installed. Paths are hashed relative
# to the tree, so a mutant copy reuses every object it shares with the tests.
OBJCACHE ?= $(if $(shell command -v ccache),ccache,)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1

RTL_F     := rtl/obm.f
CHK_F     := rtl/obm_chk.f
RAM_F     := rtl/obm_ram_generic.f
TOP       ?= obm_top

# Build options checked by lint and elab, one line each
BUILD_OPTIONS := default \
                 -GEXTENDED_EN=0 \
                 -GFORCED_SLOT_EN=0 \
                 -GFAIL_LOG_EN=0

# Repair block lists and its build options for lint and elab
REPAIR_F       := rtl/obm_repair.f
REPAIR_CHK_F   := rtl/obm_repair_chk.f
REPAIR_VLT     := rtl/obm_repair_lint.vlt
REPAIR_TOP     := obm_repair_top
REPAIR_OPTIONS := default \
                  -GNUM_MEMS=1 \
                  -GNUM_MEMS=128

# Logic BIST block lists and its build options for lint and elab
LBIST_F       := rtl/obm_lbist.f
LBIST_CHK_F   := rtl/obm_lbist_chk.f
LBIST_VLT     := rtl/obm_lbist_lint.vlt
LBIST_TOP     := obm_lbist_top
LBIST_OPTIONS := default \
                 -GNUM_CHAINS=1 \
                 -GNUM_CHAINS=512 \
                 -GDET_EN=0

SIM_VLT  := dv/common/obm_sim.vlt
VL_FLAGS := --assert --x-initial unique --x-assign unique -Wall -Wno-fatal \
            rtl/lint.vlt $(SIM_VLT)
# Compile the per-cycle code at -O1 and the run-once code (constructors, initial blocks,
# coverage point tables) at -O0, which saves a tenth of the compile time. The testbench's
# initial-block coroutines go to -O0 as well (dv/common/obm_vl_initial.mk), because GCC takes
# many minutes on the largest of them at -O1.
VL_BUILD := --binary -j $(JOBS) --build-jobs $(JOBS) -O2 --timing \
            -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
            -MAKEFLAGS --file=$(CURDIR)/dv/common/obm_vl_initial.mk \
            -CFLAGS -std=c++17 -Wno-lint -Wno-style -Wno-TIMESCALEMOD

# Builds whose runs take seconds compile their C++ at -O0, which halves their build time
# and costs a few seconds of run. The others compile the per-cycle code at -O1 and the rest,
# the initial-block coroutines among it, at -O0.
QUICK_BUILDS := formal_sim% net_% ram regs% signature tile_% top_model wrapper sys_options

# A build that no mutant row uses compiles its C++ as one file, or as two when it is not quick,
# the per-cycle code and the rest (dv/common/obm_vl_initial.mk). Every generated file on its own
# repeats the compile of the runtime headers, which took half the CPU of a build. A mutant's
# build keeps the files of its test's build, so that it finds every file the mutant leaves
# unchanged in the compiler cache.
MUTANT_ROWS   := $(shell awk -F'\t' '/^M[0-9]/ {print $$1 ":" $$9}' dv/mutants/mutants.tsv)
MUTANT_BUILDS  = $(foreach row,$(MUTANT_ROWS),\
                   $(notdir $(patsubst %/,%,$(dir $(TEST_BINARY_$(word 2,$(subst :, ,$(row))))))))
obm_whole      = $(if $(filter $(MUTANT_BUILDS),$(1)),,-MAKEFLAGS VM_PARALLEL_BUILDS=0)
obm_quick      = $(if $(filter $(QUICK_BUILDS),$(1)),\
                   -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 $(call obm_whole,$(1)),\
                   --output-groups 0 $(if $(call obm_whole,$(1)),$(call obm_whole,$(1)) \
                   -MAKEFLAGS OBM_TWO_FILES=1))

# The 128-array build and its runs are the longest chain and set the wall time on a machine
# with cores to spare. Its C++ compile leaves make's job server, which would otherwise hand
# it one slot at a time among the other builds, and every other job runs at a lower priority.
LOW     := nice -n 10
obm_low  = $(if $(filter $(BUILD)/sys128/%,$(1)),MAKEFLAGS=,$(LOW))

# Extra run arguments for every test, such as +stop_on_error for the mutant jobs
RUN_FLAGS ?=

TESTS :=
REGRESS_TESTS :=

.PHONY: all ci lint test elab formal model synth pnr pnr-report synth-repair pnr-repair pnr-repair-report \
        synth-lbist pnr-lbist pnr-lbist-report mutants clean tools-check
all: lint test elab

tools-check:
	@for t in $(VERILATOR) $(SLANG) $(YOSYS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Lint one top on each of its build options with Verilator -Wall and slang
# $(1) top, $(2) build options, $(3) waiver file, $(4) design list, $(5) checker list
define obm_lint_top
for opt in $(2); do \
  g=$$([ "$$opt" = default ] && echo "" || echo "$$opt"); \
  echo "lint: verilator $(1) $$opt"; \
  $(VERILATOR) --lint-only -Wall $(3) -f $(4) -f $(RAM_F) -f $(5) --top-module $(1) $$g; \
  echo "lint: slang $(1) $$opt"; \
  $(SLANG) -q -f $(4) -f $(RAM_F) -f $(5) --top $(1) $$g; \
done
endef

# Elaborate one top on each of its build options in Yosys, no latch, loop, undriven or
# multi-driven net
# $(1) top, $(2) build options, $(3) design list, $(4) log file
define obm_elab_top
for opt in $(2); do \
  g=$$([ "$$opt" = default ] && echo "" || echo "$$opt"); \
  echo "elab: yosys $(1) $$opt"; \
  files=$$(cat $(3) $(RAM_F) | grep -v '^\s*//' | grep -v '^\s*$$' | tr '\n' ' '); \
  $(YOSYS) -q -l $(4) -p "read_slang $$files --top $(1) $$g; \
    hierarchy -check -top $(1); proc; opt_clean; \
    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
    check -assert"; \
done
endef

# Lint: every block on every build option
lint: tools-check
	@$(call obm_lint_top,$(TOP),$(BUILD_OPTIONS),rtl/lint.vlt,$(RTL_F),$(CHK_F))
	@$(call obm_lint_top,$(REPAIR_TOP),$(REPAIR_OPTIONS),$(REPAIR_VLT),$(REPAIR_F),$(REPAIR_CHK_F))
	@$(call obm_lint_top,$(LBIST_TOP),$(LBIST_OPTIONS),$(LBIST_VLT),$(LBIST_F),$(LBIST_CHK_F))

# Elab: Yosys reads each block whole
elab: tools-check
	@mkdir -p $(BUILD)/elab
	@$(call obm_elab_top,$(TOP),$(BUILD_OPTIONS),$(RTL_F),$(BUILD)/elab/yosys.log)
	@$(call obm_elab_top,$(REPAIR_TOP),$(REPAIR_OPTIONS),$(REPAIR_F),$(BUILD)/elab/yosys_repair.log)
	@$(call obm_elab_top,$(LBIST_TOP),$(LBIST_OPTIONS),$(LBIST_F),$(BUILD)/elab/yosys_lbist.log)

# Test: every testbench registered by a dv/*/test.mk fragment
# A test that reads the whole design list also gets the bound checkers. A covered build
# (dv/coverage/coverage.mk) counts lines and cover points, and each of its runs writes
# coverage.dat beside its log, so make coverage only merges them.

# Run one test binary
# $(1) name, $(2) binary, $(3) run arguments
define obm_run
TESTS += $(1)
TEST_BINARY_$(1) := $(2)
COVERAGE_TESTS += $$(if $$(filter $(2),$$(COVERED_BINARIES)),$$(if $$(filter repair% lbist%,$(1)),,$(1)))
REPAIR_COVERAGE_TESTS += $$(if $$(filter $(2),$$(COVERED_BINARIES)),$$(if $$(filter repair%,$(1)),$(1)))
LBIST_COVERAGE_TESTS += $$(if $$(filter $(2),$$(COVERED_BINARIES)),$$(if $$(filter lbist%,$(1)),$(1)))
test-$(1): $(2)
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/coverage.dat
	@echo "run: $(1)"
	@$(call obm_low,$(2)) $(2) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/$(1)/coverage.dat $(3) $(RUN_FLAGS) 2>&1 \
	  | tee $(BUILD)/$(1)/run.log
	@grep -q "^TEST PASSED" $(BUILD)/$(1)/run.log || { echo "FAILED: $(1)"; exit 1; }
endef

# Build a test binary. After a build, deps.mk lists every source Verilator read.
# $(1) name, $(2) top module, $(3) file lists and flags
define obm_build
$(if $(call obm_covered,$(1)),COVERED_BINARIES += $(BUILD)/$(1)/V$(2))
$(BUILD)/$(1)/V$(2): $(RTL_F) $(RAM_F) $(CHK_F) $(SIM_VLT) $(if $(call obm_covered,$(1)),$(call obm_cover_files,$(1)))
	@mkdir -p $(BUILD)/$(1)
	@echo "build: $(1)"
	@$(call obm_low,$(BUILD)/$(1)/V$(2)) $(VERILATOR) $(VL_FLAGS) $(VL_BUILD) $$(call obm_quick,$(1)) \
	  $(if $(call obm_covered,$(1)),$(call obm_cover_flags,$(1))) \
	  --Mdir $(BUILD)/$(1) --top-module $(2) $(3) $(if $(findstring rtl/obm.f,$(3)),-f $(CHK_F)) \
	  -o V$(2) > $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
	@{ printf '%s:' $$@; sed -n 's/^S .* "\([^/"][^"]*\)"$$$$/ \1/p' \
	  $(BUILD)/$(1)/V$(2)__verFiles.dat | tr -d '\n'; echo; } > $(BUILD)/$(1)/deps.mk
-include $(BUILD)/$(1)/deps.mk
endef

# Build a test and run it once
# $(1) name, $(2) top module, $(3) file lists and flags, $(4) run arguments
define obm_test
$(call obm_build,$(1),$(2),$(3))
$(call obm_run,$(1),$(BUILD)/$(1)/V$(2),$(4))
endef

include dv/coverage/coverage.mk
-include $(sort $(wildcard dv/*/test.mk))

# Coverage: merge the data files that the covered runs wrote
.PHONY: coverage
coverage: tools-check $(addprefix test-,$(COVERAGE_TESTS) $(REPAIR_COVERAGE_TESTS) $(LBIST_COVERAGE_TESTS))
	@python3 scripts/coverage.py --build $(BUILD) --exclusions dv/coverage/exclusions.txt \
	  --cover dv/coverage/obm_cover.sv --target 90 $(COVERAGE_TESTS)
	@python3 scripts/coverage.py --build $(BUILD) --exclusions dv/coverage/exclusions.txt \
	  --cover dv/coverage/obm_repair_cover.sv --target 90 --lists rtl/obm_repair.f \
	  rtl/obm_ram_generic.f --checkers rtl/obm_repair_chk.f --out coverage_repair \
	  --prefix repair_ $(REPAIR_COVERAGE_TESTS)
	@python3 scripts/coverage.py --build $(BUILD) --exclusions dv/coverage/exclusions.txt \
	  --cover dv/coverage/obm_lbist_cover.sv --target 90 --lists rtl/obm_lbist.f \
	  --checkers rtl/obm_lbist_chk.f --out coverage_lbist --prefix lbist_ $(LBIST_COVERAGE_TESTS)

# Start the longest chains of build and run first, so that make -j2 ends on short jobs.
# Make starts a run only on a later pass over the goals than the pass that started its
# build, so the runs of the 128-array binary, the longest of all, go through a make of
# their own that starts them as soon as that binary is built. That make has job slots of
# its own, because in the shared pool its two 2,000,000-cycle runs waited for slots held
# by lower-priority builds and started ten minutes apart.
LONG_TESTS    := sys128_fair% sys128% sys_regs sys_fair% sys_mission sys_sched top_detect sched \
                 top_mission sys_progress sys_%
uniq          = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
ORDERED_TESTS := $(call uniq,$(foreach pattern,$(LONG_TESTS) %,$(filter $(pattern),$(TESTS))))
FULL_TESTS    := $(foreach name,$(ORDERED_TESTS),\
                   $(if $(filter $(BUILD)/sys128/%,$(TEST_BINARY_$(name))),$(name)))

.PHONY: test-full
test-full:
	@MAKEFLAGS='$(filter-out -j% --jobserver%,$(MAKEFLAGS))' $(MAKE) --no-print-directory \
	  -j$(JOBS) $(addprefix test-,$(FULL_TESTS))

test: tools-check test-full $(addprefix test-,$(filter-out $(FULL_TESTS),$(ORDERED_TESTS)))
	@[ -n "$(TESTS)" ] || { echo "no tests registered"; exit 1; }
	@echo "all tests passed: $(TESTS)"

# Long runs outside make test and CI
.PHONY: regress
regress: tools-check $(addprefix test-,$(REGRESS_TESTS))
	@echo "all regression runs passed: $(REGRESS_TESTS)"

# Formal proofs of the wrapper
formal:
	$(LOW) $(MAKE) -C formal FORMAL_BUILD=$(abspath $(BUILD))/formal

# Outside CI
model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

pnr-report:
	$(MAKE) -C syn pnr-report

synth-repair:
	$(MAKE) -C syn synth-repair

pnr-repair:
	$(MAKE) -C syn pnr-repair

pnr-repair-report:
	$(MAKE) -C syn pnr-repair-report

synth-lbist:
	$(MAKE) -C syn synth-lbist

pnr-lbist:
	$(MAKE) -C syn pnr-lbist

pnr-lbist-report:
	$(MAKE) -C syn pnr-lbist-report

# Mutants: one job per row of the table, each after the build of its test has filled the
# compiler cache, then the verdict over every row. A mutant builds with the same JOBS as
# the tests, because Verilator groups its output files by that number and any other
# grouping misses the cache. A mutant build compiles at the level of its test's build.
MUTANT_IDS  := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

# $(1) id, $(2) test
define obm_mutant
.PHONY: mutant-$(1)
mutant-$(1): $$(TEST_BINARY_$(2))
	@$(LOW) python3 scripts/mutants.py run --only $(1) --build $(BUILD)/mutants --jobs 1 \
	  --build-jobs $(JOBS)
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call obm_mutant,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@python3 scripts/mutants.py report --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

# Continuous integration, the long jobs first. Mutants wait for the build of their test and
# coverage for the runs, so they fill the end.
ci: test formal mutants coverage lint elab
