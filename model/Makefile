# Murphi protocol models

RUMUR    ?= rumur
CC       ?= cc
CFLAGS   ?= -O2 -mcx16
THREADS  ?= 2
TIMEOUT  ?= 300
MODEL_BUILD ?= ../build/model

MODELS   := obm_tile_msg obm_wrapper_pipe
RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS)

# Design switches that each reproduce one counterexample when turned off
VARIANTS := obm_wrapper_pipe:EDGE_NEEDS_DIRTY \
            obm_wrapper_pipe:FETCH_FOLLOWS_EDGE \
            obm_tile_msg:SETTLE_WINDOW

.PHONY: all counterexamples clean
.SECONDARY:
all: $(addprefix run-,$(MODELS))

$(MODEL_BUILD)/%.c: %.m | $(MODEL_BUILD)
	@echo "rumur: $<"
	@$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	@echo "cc: $@"
	@$(CC) $(CFLAGS) -o $@ $< -lpthread

$(MODEL_BUILD):
	@mkdir -p $@

# Run one model, fail on an error, an unmet cover or a run past the time limit
run-%: $(MODEL_BUILD)/%
	@echo "run: $*"
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -E "states,|cover|No error|error\(s\)" $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/  /'; \
	echo "  time: $$((end - start)) s"; \
	if [ $$rc -eq 124 ]; then echo "FAILED: $* ran past $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ]; then grep -A4 "error trace for" $(MODEL_BUILD)/$*.log | head -6; \
	  echo "FAILED: $* (full trace in $(MODEL_BUILD)/$*.log)"; exit 1; fi; \
	echo "PASSED: $*"

# Turn each switch off and show that the model then fails
counterexamples: | $(MODEL_BUILD)
	@for v in $(VARIANTS); do \
	  model=$${v%%:*}; switch=$${v##*:}; out=$(MODEL_BUILD)/$${model}_no_$${switch}; \
	  echo "variant: $$model with $$switch false"; \
	  sed "s/^  $$switch : true;/  $$switch : false;/" $$model.m > $$out.m; \
	  $(RUMUR) $(RUMUR_FLAGS) --counterexample-trace full --output $$out.c $$out.m; \
	  $(CC) $(CFLAGS) -o $$out $$out.c -lpthread; \
	  if timeout $(TIMEOUT) $$out > $$out.log 2>&1; then \
	    echo "FAILED: $$model passed without $$switch"; exit 1; fi; \
	  grep -A2 "error trace for" $$out.log | sed -n 3p | sed 's/^[[:space:]]*/  found: /'; \
	done

clean:
	rm -rf $(MODEL_BUILD)
