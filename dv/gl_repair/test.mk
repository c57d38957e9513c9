# Gate-level tests of the repair block's layout build, outside CI

GLR_WORK_HOME ?= build/syn
GLR_RESULTS   := $(GLR_WORK_HOME)/results/asap7/osier_repair/pnr
GLR_BUILD     := $(BUILD)/gl_repair
GLR_STDCELL   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLR_SEQ_SRC    = $(wildcard $(GLR_STDCELL)/*SEQ_RVT*.v)
GLR_SEQ        = $(GLR_BUILD)/cells/$(notdir $(GLR_SEQ_SRC))
GLR_CELLS      = $(filter-out $(GLR_SEQ_SRC),$(wildcard $(GLR_STDCELL)/*RVT*.v)) $(GLR_SEQ) \
                 $(GLR_STDCELL)/empty.v
GLR_FAKERAM   := syn/asap7/obm_fakeram7_model.sv $(sort $(wildcard syn/asap7/fakeram7_*.sv))
IVERILOG      ?= iverilog
VVP           ?= vvp

# Routed netlist when the layout has finished, the synthesized one otherwise. NETLIST on the
# command line or in the environment chooses another, as for make gl-test.
GLR_NETLIST := $(strip $(if $(filter command% environment%,$(origin NETLIST)),$(NETLIST),\
                 $(firstword $(wildcard $(GLR_RESULTS)/6_final.v $(GLR_RESULTS)/1_synth.v \
                                        $(GLR_RESULTS)/1_2_yosys.v))))
GLR_KIND    := $(if $(filter 6_final.v,$(notdir $(GLR_NETLIST))),routed,$(if $(filter 1_synth.v \
                 1_2_yosys.v,$(notdir $(GLR_NETLIST))),synthesized,given by NETLIST))

GLR_VL_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
                -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -j $(JOBS) \
                --build-jobs $(JOBS) -CFLAGS -O1 -CFLAGS -std=c++17
GLR_TB_FILES := -Idv/common -Idv/repair -Idv/repair_e2e -Idv/gl_repair dv/common/obm_tb_pkg.sv \
                dv/repair/obm_repair_ref_pkg.sv dv/repair/obm_repair_fuse_model.sv \
                dv/repair_e2e/obm_repair_e2e_pkg.sv dv/repair_e2e/obm_repair_sram_model.sv \
                dv/gl_repair/obm_gl_repair_tb.sv
GLR_TB_DEPS  := $(wildcard dv/common/*.sv dv/common/*.svh) dv/repair/obm_repair_ref_pkg.sv \
                dv/repair/obm_repair_fuse_model.sv dv/repair_e2e/obm_repair_e2e_pkg.sv \
                dv/repair_e2e/obm_repair_sram_model.sv dv/gl_repair/obm_gl_repair_tb.sv \
                dv/gl_repair/obm_gl_repair_steps.svh $(GLR_FAKERAM)
GLR_RUN      := +verilator+rand+reset+2 +verilator+seed+71 +watchdog=1000000

.PHONY: gl-test-repair gl-test-repair-rtl gl-test-repair-net gl-reset-repair gl-repair-cells \
        gl-repair-netlist

gl-repair-cells:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(GLR_STDCELL)/empty.v" ] || \
	  { echo "gl repair: no ASAP7 cell models, FLOW_HOME must point at the OpenROAD flow"; exit 1; }

gl-repair-netlist: gl-repair-cells
	@[ -n "$(GLR_NETLIST)" ] || \
	  { echo "gl repair: no netlist in $(GLR_RESULTS), run make pnr-repair"; exit 1; }
	@[ -f "$(GLR_NETLIST)" ] || { echo "gl repair: netlist $(GLR_NETLIST) not found"; exit 1; }
	@echo "gl repair: netlist $(GLR_NETLIST) ($(GLR_KIND))"

# Give every flop output a 10 ps delay in a copy of the flop models, as for make gl-test. The
# simulators drop the models' specify blocks, so a flop that feeds a flop directly would
# otherwise race with it and take the new value in the same clock edge.
$(GLR_SEQ): $(GLR_SEQ_SRC) | gl-repair-cells
	@mkdir -p $(@D)
	@[ -n "$(GLR_SEQ_SRC)" ] || { echo "gl repair: no ASAP7 flop models in $(GLR_STDCELL)"; exit 1; }
	@sed -E 's/^([[:space:]]*)buf \((QN?), /\1buf #0.01 (\2, /' $< > $@
	@[ "$$(grep -c 'buf #0.01 (QN\?,' $@)" = "$$(grep -c 'buf (QN\?,' $<)" ] || \
	  { echo "gl repair: flop outputs of $< not all delayed"; exit 1; }

# Rebuild when the netlist path changes, for example when the routed one appears
$(GLR_BUILD)/netlist.txt: gl-repair-netlist
	@mkdir -p $(@D)
	@echo "$(abspath $(GLR_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GLR_NETLIST))" > $@

# Top-level test on the RTL of the layout build, then on the netlist
gl-test-repair: gl-test-repair-rtl gl-test-repair-net

$(GLR_BUILD)/rtl/Vobm_gl_repair_tb: $(shell cat $(REPAIR_F) $(REPAIR_CHK_F) 2>/dev/null) \
                                    $(GLR_TB_DEPS) syn/obm_repair_synth_top.sv \
                                    syn/asap7/obm_sram_1rw.sv
	@mkdir -p $(@D)
	@echo "gl-test-repair: build on the RTL"
	@$(VERILATOR) $(GLR_VL_FLAGS) -DOBM_GL_RTL --Mdir $(@D) --top-module obm_gl_repair_tb \
	  -f $(REPAIR_F) -f $(REPAIR_CHK_F) -f syn/obm_ram_asap7.f syn/obm_repair_synth_top.sv \
	  $(GLR_TB_FILES) -o Vobm_gl_repair_tb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(GLR_BUILD)/net/Vobm_gl_repair_tb: $(GLR_BUILD)/netlist.txt $(GLR_NETLIST) $(GLR_TB_DEPS) \
                                    rtl/obm_repair_pkg.sv rtl/obm_repair_segment.sv \
                                    rtl/obm_repair_segment_chk.sv $(GLR_SEQ) | gl-repair-cells
	@mkdir -p $(@D)
	@echo "gl-test-repair: build on $(GLR_NETLIST)"
	@$(VERILATOR) $(GLR_VL_FLAGS) --Mdir $(@D) --top-module obm_gl_repair_tb rtl/obm_repair_pkg.sv \
	  rtl/obm_repair_segment.sv rtl/obm_repair_segment_chk.sv $(GLR_TB_FILES) $(GLR_NETLIST) \
	  $(GLR_CELLS) $(GLR_FAKERAM) -o Vobm_gl_repair_tb > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }

gl-test-repair-rtl: $(GLR_BUILD)/rtl/Vobm_gl_repair_tb
	@echo "gl-test-repair: run on the RTL of obm_repair_synth_top, NUM_SLOTS = 2"
	@start=$$(date +%s); $< $(GLR_RUN) 2>&1 | tee $(GLR_BUILD)/rtl/run.log; \
	  echo "gl-test-repair: RTL run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GLR_BUILD)/rtl/run.log || { echo "FAILED: gl-test-repair on the RTL"; exit 1; }

gl-test-repair-net: gl-repair-netlist $(GLR_BUILD)/net/Vobm_gl_repair_tb
	@echo "gl-test-repair: run on $(GLR_NETLIST) ($(GLR_KIND))"
	@start=$$(date +%s); $(GLR_BUILD)/net/Vobm_gl_repair_tb $(GLR_RUN) 2>&1 | \
	  tee $(GLR_BUILD)/net/run.log; \
	  echo "gl-test-repair: netlist run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GLR_BUILD)/net/run.log || \
	  { echo "FAILED: gl-test-repair on $(GLR_NETLIST) ($(GLR_KIND))"; exit 1; }

# Reset from X in Icarus Verilog
$(GLR_BUILD)/reset/obm_gl_repair_reset.vvp: $(GLR_BUILD)/netlist.txt $(GLR_NETLIST) \
                                            dv/gl_repair/obm_gl_repair_reset_tb.sv \
                                            $(GLR_FAKERAM) $(GLR_SEQ) | gl-repair-cells
	@mkdir -p $(@D)
	@echo "gl-reset-repair: build on $(GLR_NETLIST)"
	@$(IVERILOG) -g2012 -o $@ -s obm_gl_repair_reset_tb dv/gl_repair/obm_gl_repair_reset_tb.sv \
	  $(GLR_NETLIST) $(GLR_CELLS) $(GLR_FAKERAM) > $(@D)/build.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $(@D)/build.log | tail -40; exit 1; }

gl-reset-repair: gl-repair-netlist $(GLR_BUILD)/reset/obm_gl_repair_reset.vvp
	@echo "gl-reset-repair: run on $(GLR_NETLIST) ($(GLR_KIND))"
	@start=$$(date +%s); $(VVP) -n $(GLR_BUILD)/reset/obm_gl_repair_reset.vvp 2>&1 | \
	  tee $(GLR_BUILD)/reset/run.log; \
	  echo "gl-reset-repair: run took $$(( $$(date +%s) - start )) s"
	@grep -q "^TEST PASSED" $(GLR_BUILD)/reset/run.log || \
	  { echo "FAILED: gl-reset-repair on $(GLR_NETLIST) ($(GLR_KIND))"; exit 1; }
