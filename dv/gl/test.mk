# Gate-level tests of the reduced layout build, outside CI

GL_WORK_HOME ?= build/syn
GL_RESULTS   := $(GL_WORK_HOME)/results/asap7/osier_pnr/base
GL_BUILD     := $(BUILD)/gl
GL_STDCELL   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_SEQ_SRC    = $(wildcard $(GL_STDCELL)/*SEQ_RVT*.v)
GL_SEQ        = $(GL_BUILD)/cells/$(notdir $(GL_SEQ_SRC))
GL_CELLS      = $(filter-out $(GL_SEQ_SRC),$(wildcard $(GL_STDCELL)/*RVT*.v)) $(GL_SEQ) \
                $(GL_STDCELL)/empty.v
GL_FAKERAM   := syn/asap7/obm_fakeram7_model.sv $(sort $(wildcard syn/asap7/fakeram7_*.sv))
IVERILOG     ?= iverilog
VVP          ?= vvp

# Routed netlist when the layout has finished, the synthesized one otherwise
NETLIST ?= $(firstword $(wildcard $(GL_RESULTS)/6_final.v $(GL_RESULTS)/1_synth.v \
                                  $(GL_RESULTS)/1_2_yosys.v))
GL_KIND := $(if $(filter 6_final.v,$(notdir $(NETLIST))),routed,$(if $(filter 1_synth.v \
             1_2_yosys.v,$(notdir $(NETLIST))),synthesized,given by NETLIST))

GL_VL_FLAGS := --binary --timing --x-initial unique --x-assign unique -Wno-fatal -Wno-lint \
               -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -j $(JOBS) --build-jobs $(JOBS) \
               -CFLAGS -O1 -CFLAGS -std=c++17
GL_TB_FILES := -Idv/common -Idv/gl dv/common/obm_tb_pkg.sv dv/gl/obm_gl_pkg.sv \
               dv/gl/obm_gl_probe.sv dv/gl/obm_gl_tb.sv
GL_TB_DEPS  := $(wildcard dv/common/*.sv dv/common/*.svh) dv/gl/obm_gl_pkg.sv \
               dv/gl/obm_gl_probe.sv dv/gl/obm_gl_tb.sv $(GL_FAKERAM)
GL_RUN      := +verilator+rand+reset+2 +verilator+seed+61

.PHONY: gl-test gl-test-rtl gl-test-net gl-reset gl-synth gl-netlist gl-cells

gl-cells:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(GL_STDCELL)/empty.v" ] || \
	  { echo "gl: no ASAP7 cell models, FLOW_HOME must point at the OpenROAD flow"; exit 1; }

gl-netlist: gl-cells
	@[ -n "$(NETLIST)" ] || { echo "gl: no netlist in $(GL_RESULTS), run make pnr or make gl-synth"; \
	  exit 1; }
	@[ -f "$(NETLIST)" ] || { echo "gl: netlist $(NETLIST) not found"; exit 1; }
	@echo "gl: netlist $(NETLIST) ($(GL_KIND))"

# Give every flop output a 10 ps delay in a copy of the flop models made at build time. The
# simulators drop the models' specify blocks, so a flop that feeds a flop directly would
# otherwise race with it and take the new value in the same clock edge.
$(GL_SEQ): $(GL_SEQ_SRC) | gl-cells
	@mkdir -p $(@D)
	@[ -n "$(GL_SEQ_SRC)" ] || { echo "gl: no ASAP7 flop models in $(GL_STDCELL)"; exit 1; }
	@sed -E 's/^([[:space:]]*)buf \((QN?), /\1buf #0.01 (\2, /' $< > $@
	@[ "$$(grep -c 'buf #0.01 (QN\?,' $@)" = "$$(grep -c 'buf (QN\?,' $<)" ] || \
	  { echo "gl: flop outputs of $< not all delayed"; exit 1; }

# Rebuild when the netlist path changes, for example when the routed one appears
$(GL_BUILD)/netlist.txt: gl-netlist
	@mkdir -p $(@D)
	@echo "$(abspath $(NETLIST))" | cmp -s - $@ || echo "$(abspath $(NETLIST))" > $@

# Synthesis of the reduced build alone, a few minutes
gl-synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "gl: FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	@echo "gl-synth: reduced build to $(GL_RESULTS)"
	cd syn && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config_pnr.mk \
	  WORK_HOME=$(abspath $(GL_WORK_HOME)) NUM_CORES=$(JOBS) TMPDIR=/tmp synth

# Top-level test on the RTL of the reduced build, then on the netlist
gl-test: gl-test-rtl gl-test-net

$(GL_BUILD)/rtl/Vobm_gl_tb: $(shell cat $(RTL_F) 2>/dev/null) $(GL_TB_DEPS) syn/obm_synth_top.sv \
                            syn/asap7/obm_sram_1rw.sv
	@mkdir -p $(@D)
	@echo "gl-test: build on the RTL"
	@$(VERILATOR) $(GL_VL_FLAGS) --assert -DOBM_GL_RTL --Mdir $(@D) --top-module obm_gl_tb \
	  -f $(RTL_F) -f $(CHK_F) -f syn/obm_ram_asap7.f syn/obm_synth_top.sv $(GL_TB_FILES) \
	  -o Vobm_gl_tb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(GL_BUILD)/net/Vobm_gl_tb: $(GL_BUILD)/netlist.txt $(NETLIST) $(GL_TB_DEPS) rtl/obm_pkg.sv \
                            $(GL_SEQ) | gl-cells
	@mkdir -p $(@D)
	@echo "gl-test: build on $(NETLIST)"
	@$(VERILATOR) $(GL_VL_FLAGS) --Mdir $(@D) --top-module obm_gl_tb rtl/obm_pkg.sv \
	  $(GL_TB_FILES) $(NETLIST) $(GL_CELLS) $(GL_FAKERAM) \
	  -o Vobm_gl_tb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

gl-test-rtl: $(GL_BUILD)/rtl/Vobm_gl_tb
	@echo "gl-test: run on the RTL of obm_synth_top, REDUCED = 1"
	@start=$$(date +%s); $< $(GL_RUN) 2>&1 | tee $(GL_BUILD)/rtl/run.log; \
	  echo "gl-test: RTL run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GL_BUILD)/rtl/run.log || { echo "FAILED: gl-test on the RTL"; exit 1; }

gl-test-net: gl-netlist $(GL_BUILD)/net/Vobm_gl_tb
	@echo "gl-test: run on $(NETLIST) ($(GL_KIND))"
	@start=$$(date +%s); $(GL_BUILD)/net/Vobm_gl_tb $(GL_RUN) 2>&1 | tee $(GL_BUILD)/net/run.log; \
	  echo "gl-test: netlist run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GL_BUILD)/net/run.log || \
	  { echo "FAILED: gl-test on $(NETLIST) ($(GL_KIND))"; exit 1; }

# Reset from X in Icarus Verilog
$(GL_BUILD)/reset/obm_gl_reset.vvp: $(GL_BUILD)/netlist.txt $(NETLIST) dv/gl/obm_gl_reset_tb.sv \
                                    $(GL_FAKERAM) $(GL_SEQ) | gl-cells
	@mkdir -p $(@D)
	@echo "gl-reset: build on $(NETLIST)"
	@$(IVERILOG) -g2012 -o $@ -s obm_gl_reset_tb dv/gl/obm_gl_reset_tb.sv $(NETLIST) $(GL_CELLS) \
	  $(GL_FAKERAM) > $(@D)/build.log 2>&1 || { grep -v 'sorry: ifnone' $(@D)/build.log | tail -40; exit 1; }

gl-reset: gl-netlist $(GL_BUILD)/reset/obm_gl_reset.vvp
	@echo "gl-reset: run on $(NETLIST) ($(GL_KIND))"
	@$(VVP) -n $(GL_BUILD)/reset/obm_gl_reset.vvp 2>&1 | tee $(GL_BUILD)/reset/run.log
	@grep -q "^TEST PASSED" $(GL_BUILD)/reset/run.log || \
	  { echo "FAILED: gl-reset on $(NETLIST) ($(GL_KIND))"; exit 1; }
