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

VL_FLAGS := --assert --x-initial unique --x-assign unique -Wall -Wno-fatal \
            rtl/lint.vlt
VL_BUILD := --binary -j $(JOBS) --build-jobs $(JOBS) -O2 --timing \
            -CFLAGS -O1 -CFLAGS -std=c++17 -Wno-lint -Wno-style -Wno-TIMESCALEMOD

TESTS :=

.PHONY: all ci lint test elab formal model synth pnr mutants clean tools-check
all: lint test elab

tools-check:
	@for t in $(VERILATOR) $(SLANG) $(YOSYS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Lint: Verilator -Wall and slang on every build option
lint: tools-check
	@for opt in $(BUILD_OPTIONS); do \
	  g=$$([ "$$opt" = default ] && echo "" || echo "$$opt"); \
	  echo "lint: verilator $(TOP) $$opt"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) -f $(RAM_F) -f $(CHK_F) \
	    --top-module $(TOP) $$g; \
	  echo "lint: slang $(TOP) $$opt"; \
	  $(SLANG) -q -f $(RTL_F) -f $(RAM_F) -f $(CHK_F) --top $(TOP) $$g; \
	done

# Elab: Yosys reads the whole design, no latch, loop, undriven or multi-driven net
elab: tools-check
	@mkdir -p $(BUILD)/elab
	@for opt in $(BUILD_OPTIONS); do \
	  g=$$([ "$$opt" = default ] && echo "" || echo "$$opt"); \
	  echo "elab: yosys $(TOP) $$opt"; \
	  files=$$(cat $(RTL_F) $(RAM_F) | grep -v '^\s*//' | grep -v '^\s*$$' | tr '\n' ' '); \
	  $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "read_slang $$files --top $(TOP) $$g; \
	    hierarchy -check -top $(TOP); proc; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert"; \
	done

# Test: every testbench registered by a dv/*/test.mk fragment
# A test that reads the whole design list also gets the bound checkers.
# $(1) name, $(2) top module, $(3) file lists and flags, $(4) run arguments
define obm_test
TESTS += $(1)
$(BUILD)/$(1)/V$(2): $$(shell cat $(RTL_F) $(RAM_F) 2>/dev/null) $$(wildcard dv/*/*.sv dv/*/*.f dv/*/*.svh rtl/*.sv)
	@mkdir -p $(BUILD)/$(1)
	@echo "build: $(1)"
	@$(VERILATOR) $(VL_FLAGS) $(VL_BUILD) --Mdir $(BUILD)/$(1) --top-module $(2) $(3) \
	  $(if $(findstring rtl/obm.f,$(3)),-f $(CHK_F)) -o V$(2) > $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
test-$(1): $(BUILD)/$(1)/V$(2)
	@echo "run: $(1)"
	@$(BUILD)/$(1)/V$(2) +verilator+rand+reset+2 $(4) 2>&1 | tee $(BUILD)/$(1)/run.log
	@grep -q "^TEST PASSED" $(BUILD)/$(1)/run.log || { echo "FAILED: $(1)"; exit 1; }
endef

-include $(sort $(wildcard dv/*/test.mk))
include dv/coverage/coverage.mk

test: tools-check $(addprefix test-,$(TESTS))
	@[ -n "$(TESTS)" ] || { echo "no tests registered"; exit 1; }
	@echo "all tests passed: $(TESTS)"

# Formal proofs of the wrapper
formal:
	$(MAKE) -C formal

# Outside CI
model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# Continuous integration
ci: lint test elab formal coverage mutants
