# Gate-level tests of the logic BIST block's layout build, outside CI

GLL_WORK_HOME ?= build/syn
GLL_RESULTS   := $(GLL_WORK_HOME)/results/asap7/osier_lbist/base
GLL_BUILD     := $(BUILD)/gl_lbist
GLL_STDCELL   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLL_SEQ_SRC    = $(wildcard $(GLL_STDCELL)/*SEQ_RVT*.v)
GLL_SEQ        = $(GLL_BUILD)/cells/$(notdir $(GLL_SEQ_SRC))
GLL_CELLS      = $(filter-out $(GLL_SEQ_SRC),$(wildcard $(GLL_STDCELL)/*RVT*.v)) $(GLL_SEQ) \
                 $(GLL_STDCELL)/empty.v
IVERILOG      ?= iverilog
VVP           ?= vvp

# Routed netlist when the layout has finished, the synthesized one otherwise. NETLIST on the
# command line or in the environment chooses another, as for make gl-test.
GLL_NETLIST := $(strip $(if $(filter command% environment%,$(origin NETLIST)),$(NETLIST),\
                 $(firstword $(wildcard $(GLL_RESULTS)/6_final.v $(GLL_RESULTS)/1_synth.v \
                                        $(GLL_RESULTS)/1_2_yosys.v))))
GLL_KIND    := $(if $(filter 6_final.v,$(notdir $(GLL_NETLIST))),routed,$(if $(filter 1_synth.v \
                 1_2_yosys.v,$(notdir $(GLL_NETLIST))),synthesized,given by NETLIST))

GLL_VL_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
                -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -j $(JOBS) \
                --build-jobs $(JOBS) -CFLAGS -O1 -CFLAGS -std=c++17
GLL_TB_FILES := -Idv/common -Idv/lbist dv/common/obm_tb_pkg.sv dv/lbist/obm_lbist_ref_pkg.sv \
                dv/lbist/obm_lbist_core.sv dv/gl_lbist/obm_gl_lbist_tb.sv
GLL_TB_DEPS  := $(wildcard dv/common/*.sv dv/common/*.svh) dv/lbist/obm_lbist_ref_pkg.sv \
                dv/lbist/obm_lbist_core.sv dv/lbist/obm_lbist_sys_agent.svh \
                dv/lbist/obm_lbist_stream_src.svh dv/gl_lbist/obm_gl_lbist_tb.sv
GLL_RUN      := +verilator+rand+reset+2 +verilator+seed+81 +watchdog=60000

.PHONY: gl-test-lbist gl-test-lbist-rtl gl-test-lbist-net gl-reset-lbist gl-lbist-cells \
        gl-lbist-netlist

gl-lbist-cells:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(GLL_STDCELL)/empty.v" ] || \
	  { echo "gl lbist: no ASAP7 cell models, FLOW_HOME must point at the OpenROAD flow"; exit 1; }

gl-lbist-netlist: gl-lbist-cells
	@[ -n "$(GLL_NETLIST)" ] || \
	  { echo "gl lbist: no netlist in $(GLL_RESULTS), run make synth-lbist or make pnr-lbist"; \
	    exit 1; }
	@[ -f "$(GLL_NETLIST)" ] || { echo "gl lbist: netlist $(GLL_NETLIST) not found"; exit 1; }
	@echo "gl lbist: netlist $(GLL_NETLIST) ($(GLL_KIND))"

# Give every flop output a 10 ps delay in a copy of the flop models, as for make gl-test. The
# simulators drop the models' specify blocks, so a flop that feeds a flop directly would
# otherwise race with it and take the new value in the same clock edge.
$(GLL_SEQ): $(GLL_SEQ_SRC) | gl-lbist-cells
	@mkdir -p $(@D)
	@[ -n "$(GLL_SEQ_SRC)" ] || { echo "gl lbist: no ASAP7 flop models in $(GLL_STDCELL)"; exit 1; }
	@sed -E 's/^([[:space:]]*)buf \((QN?), /\1buf #0.01 (\2, /' $< > $@
	@[ "$$(grep -c 'buf #0.01 (QN\?,' $@)" = "$$(grep -c 'buf (QN\?,' $<)" ] || \
	  { echo "gl lbist: flop outputs of $< not all delayed"; exit 1; }

# Rebuild when the netlist path changes, for example when the routed one appears
$(GLL_BUILD)/netlist.txt: gl-lbist-netlist
	@mkdir -p $(@D)
	@echo "$(abspath $(GLL_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GLL_NETLIST))" > $@

# Top-level test on the RTL of the layout build, then on the netlist. The two builds run one
# after the other, so that they never take more than JOBS cores between them.
gl-test-lbist:
	@$(MAKE) --no-print-directory gl-test-lbist-rtl
	@$(MAKE) --no-print-directory gl-test-lbist-net

$(GLL_BUILD)/rtl/Vobm_gl_lbist_tb: $(shell cat $(LBIST_F) $(LBIST_CHK_F) 2>/dev/null) \
                                   $(GLL_TB_DEPS)
	@mkdir -p $(@D)
	@echo "gl-test-lbist: build on the RTL"
	@start=$$(date +%s); $(VERILATOR) $(GLL_VL_FLAGS) -DOBM_GL_RTL --Mdir $(@D) \
	  --top-module obm_gl_lbist_tb -f $(LBIST_F) -f $(LBIST_CHK_F) $(GLL_TB_FILES) \
	  -o Vobm_gl_lbist_tb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	  echo "gl-test-lbist: RTL build took $$(( $$(date +%s) - start )) s"

$(GLL_BUILD)/net/Vobm_gl_lbist_tb: $(GLL_BUILD)/netlist.txt $(GLL_NETLIST) $(GLL_TB_DEPS) \
                                   $(GLL_SEQ) | gl-lbist-cells
	@mkdir -p $(@D)
	@echo "gl-test-lbist: build on $(GLL_NETLIST)"
	@start=$$(date +%s); $(VERILATOR) $(GLL_VL_FLAGS) --Mdir $(@D) --top-module obm_gl_lbist_tb \
	  $(GLL_TB_FILES) $(GLL_NETLIST) $(GLL_CELLS) -o Vobm_gl_lbist_tb > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }; \
	  echo "gl-test-lbist: netlist build took $$(( $$(date +%s) - start )) s"

gl-test-lbist-rtl: $(GLL_BUILD)/rtl/Vobm_gl_lbist_tb
	@echo "gl-test-lbist: run on the RTL of obm_lbist_top, NUM_CHAINS 256"
	@start=$$(date +%s); $< $(GLL_RUN) 2>&1 | tee $(GLL_BUILD)/rtl/run.log; \
	  echo "gl-test-lbist: RTL run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GLL_BUILD)/rtl/run.log || \
	  { echo "FAILED: gl-test-lbist on the RTL"; exit 1; }

gl-test-lbist-net: gl-lbist-netlist $(GLL_BUILD)/net/Vobm_gl_lbist_tb
	@echo "gl-test-lbist: run on $(GLL_NETLIST) ($(GLL_KIND))"
	@start=$$(date +%s); $(GLL_BUILD)/net/Vobm_gl_lbist_tb $(GLL_RUN) 2>&1 | \
	  tee $(GLL_BUILD)/net/run.log; \
	  echo "gl-test-lbist: netlist run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GLL_BUILD)/net/run.log || \
	  { echo "FAILED: gl-test-lbist on $(GLL_NETLIST) ($(GLL_KIND))"; exit 1; }

# Reset from X in Icarus Verilog
$(GLL_BUILD)/reset/obm_gl_lbist_reset.vvp: $(GLL_BUILD)/netlist.txt $(GLL_NETLIST) \
                                           dv/gl_lbist/obm_gl_lbist_reset_tb.sv $(GLL_SEQ) | \
                                           gl-lbist-cells
	@mkdir -p $(@D)
	@echo "gl-reset-lbist: build on $(GLL_NETLIST)"
	@$(IVERILOG) -g2012 -o $@ -s obm_gl_lbist_reset_tb dv/gl_lbist/obm_gl_lbist_reset_tb.sv \
	  $(GLL_NETLIST) $(GLL_CELLS) > $(@D)/build.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $(@D)/build.log | tail -40; exit 1; }

gl-reset-lbist: gl-lbist-netlist $(GLL_BUILD)/reset/obm_gl_lbist_reset.vvp
	@echo "gl-reset-lbist: run on $(GLL_NETLIST) ($(GLL_KIND))"
	@start=$$(date +%s); $(VVP) -n $(GLL_BUILD)/reset/obm_gl_lbist_reset.vvp 2>&1 | \
	  tee $(GLL_BUILD)/reset/run.log; \
	  echo "gl-reset-lbist: run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GLL_BUILD)/reset/run.log || \
	  { echo "FAILED: gl-reset-lbist on $(GLL_NETLIST) ($(GLL_KIND))"; exit 1; }
