# Wrapper proofs

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

SBY   ?= sby
FORMAL_BUILD ?= ../build/formal
export TMPDIR ?= /tmp

TASKS := prove_forced prove_unforced prove_odd prove_refusal pdr_forced cover_forced

.PHONY: all tools-check $(TASKS)

all: $(TASKS)
	@echo "formal: every task passed ($(TASKS))"

tools-check:
	@for t in $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2; do \
	  command -v $$t >/dev/null || { echo "formal: missing tool $$t"; exit 1; }; done

# Run one task, then report its status, bound and time from the sby work directory
$(TASKS): tools-check
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $@ started"
	@$(SBY) -f -d $(FORMAL_BUILD)/$@ obm_wrapper.sby $@ > $(FORMAL_BUILD)/$@.log 2>&1 || true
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
	grep -E "failed assertion|unreached cover|counterexample trace" $$dir/logfile.txt | sed 's/^.*summary: */formal:   /' || true; \
	[ "$$status" = PASS ]
