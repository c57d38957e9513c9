# Wrapper, repair block and logic BIST block proofs

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

SBY   ?= sby
FORMAL_BUILD ?= ../build/formal
export TMPDIR ?= /tmp

WRAPPER_TASKS := prove_forced prove_unforced prove_odd prove_refusal pdr_forced cover_forced
SECDED_TASKS  := secded_prove secded_pdr
SEGMENT_TASKS := segment_d64 segment_d64_pdr segment_rows segment_ios segment_none segment_wide \
                 segment_cover
LBIST_TASKS   := lbist_safety lbist_safety_pr lbist_safety_pdr lbist_safety_wide \
                 lbist_safety_wide_pdr lbist_safety_cover
TASKS         := $(WRAPPER_TASKS) $(SECDED_TASKS) $(SEGMENT_TASKS) $(LBIST_TASKS)

$(WRAPPER_TASKS): SBY_FILE := obm_wrapper.sby
$(SECDED_TASKS):  SBY_FILE := obm_repair_secded.sby
$(SEGMENT_TASKS): SBY_FILE := obm_repair_segment.sby
$(LBIST_TASKS):   SBY_FILE := obm_lbist_safety.sby

.PHONY: all tools-check $(TASKS)

all: $(TASKS)
	@echo "formal: every task passed ($(TASKS))"

tools-check:
	@for t in $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do \
	  command -v $$t >/dev/null || { echo "formal: missing tool $$t"; exit 1; }; done

# Run one task, then report its status, bound and time from the sby work directory
$(TASKS): tools-check
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $@ started"
	@$(SBY) -f -d $(FORMAL_BUILD)/$@ $(SBY_FILE) $@ > $(FORMAL_BUILD)/$@.log 2>&1 || true
	@dir=$(FORMAL_BUILD)/$@; \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || echo ERROR); \
	mode=$$(sed -n 's/^mode //p' $$dir/config.sby); \
	depth=$$(sed -n 's/^depth //p' $$dir/config.sby); \
	secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir/logfile.txt); \
	if grep -q "successful proof by k-induction" $$dir/logfile.txt; then how="k-induction, depth $$depth"; \
	elif grep -q "abc pdr" $$dir/config.sby; then how="abc pdr, unbounded"; \
	elif [ "$$mode" = cover ]; then how="cover, depth $$depth, last reached at step $$(grep -o 'reached cover statement.* step [0-9]*' $$dir/logfile.txt | sed 's/.* //' | sort -n | tail -1)"; \
	else how="$$mode, depth $$depth"; fi; \
	echo "formal: $@ $$status ($$how, $${secs:-?} s)"; \
	grep -E "failed assertion|unreached cover|counterexample trace|ERROR:" $$dir/logfile.txt | sed -E 's/^SBY +[0-9:]+ \[[^]]*\] (summary: *)?/formal:   /' || true; \
	[ "$$status" = PASS ]
