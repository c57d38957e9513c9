# Osier-MBIST synthesis and layout on ASAP7

ifndef FLOW_HOME
$(error FLOW_HOME must point at the OpenROAD flow directory)
endif

NUM_CORES ?= 4
WORK_HOME ?= $(abspath ../build/syn)
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK_HOME) TMPDIR=/tmp
STA_NOISE = grep -v 'STA-1111\|STA-1140\|^read_liberty'

FULL  = asap7/osier_full/base
UNITS = asap7/osier_units/base
PNR   = asap7/osier_pnr/base
REPAIR = asap7/osier_repair/base
REPAIR_PNR = asap7/osier_repair/pnr
REPAIR_PNR_ARGS = DESIGN_CONFIG=$(CURDIR)/config_repair.mk FLOW_VARIANT=pnr OBR_SLOTS=2
REPAIR_UNITS = u_analyzer u_table u_fuse_ctrl u_loader u_chain u_apb
LBIST = asap7/osier_lbist/base
LBIST_UNITS = u_apb u_session u_seq u_stream u_decomp u_compact

.PHONY: synth synth-full synth-units pnr pnr-report synth-repair pnr-repair pnr-repair-report \
        synth-lbist pnr-lbist pnr-lbist-report

synth: synth-full synth-units

# Full 128-array build: netlist, timing by path group, cells and flops per tile
synth-full:
	@echo "synth: 128 arrays"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config.mk synth
	@echo "synth: timing at the slow and fast corners"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config.mk RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  OBM_DESIGN=1_synth.odb OBM_DESIGN_SDC=1_synth.sdc OBM_PLACED=0 run 2>&1 | $(STA_NOISE) \
	  > $(WORK_HOME)/reports/$(FULL)/obm_timing.txt
	grep -A12 '^max_delay/setup group\|^min_delay/hold group\|^worst slack\|^tns' \
	  $(WORK_HOME)/reports/$(FULL)/obm_timing.txt
	@echo "synth: cells and flops"
	python3 report_area.py tiles $(WORK_HOME)/reports/$(FULL)/synth_stat.txt \
	  $(WORK_HOME)/results/$(FULL)/1_2_yosys.v | tee $(WORK_HOME)/reports/$(FULL)/obm_area.txt

# Reduced build kept per unit, for cells and flops by unit
synth-units:
	@echo "synth: 4 arrays kept per unit"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_units.mk synth
	python3 report_area.py units $(WORK_HOME)/reports/$(UNITS)/synth_stat.txt \
	  | tee $(WORK_HOME)/reports/$(UNITS)/obm_units.txt

# Reduced 4-array build through the stock flow to a routed layout
pnr:
	@echo "pnr: 4 arrays (64x8, 100x13, 128x64, 256x32)"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_pnr.mk
	@echo "pnr: timing of the routed layout at the slow and fast corners"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_pnr.mk RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  OBM_DESIGN=6_final.odb OBM_DESIGN_SDC=6_final.sdc OBM_PLACED=1 run 2>&1 | $(STA_NOISE) \
	  > $(WORK_HOME)/reports/$(PNR)/obm_timing.txt
	@echo "pnr: sign-off figures"
	python3 report_pnr.py $(WORK_HOME)/logs/$(PNR) $(WORK_HOME)/reports/$(PNR)

# Sign-off figures of the layout already in WORK_HOME, without running the flow
pnr-report:
	python3 report_pnr.py $(WORK_HOME)/logs/$(PNR) $(WORK_HOME)/reports/$(PNR)

# Repair block at 128 memories: netlist, timing by path group, cells and flops per unit
synth-repair:
	@echo "synth-repair: 128 memories, 8 slots, 256 fuse words"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_repair.mk synth
	@echo "synth-repair: timing at the slow and fast corners"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_repair.mk RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  OBM_DESIGN=1_synth.odb OBM_DESIGN_SDC=1_synth.sdc OBM_PLACED=0 OBM_RESETS=rst_ni run 2>&1 \
	  | $(STA_NOISE) > $(WORK_HOME)/reports/$(REPAIR)/obm_synth_timing.txt
	grep -A12 '^max_delay/setup group\|^min_delay/hold group\|^worst slack\|^tns' \
	  $(WORK_HOME)/reports/$(REPAIR)/obm_synth_timing.txt
	@echo "synth-repair: cells and flops per unit"
	python3 report_area.py units $(WORK_HOME)/reports/$(REPAIR)/synth_stat.txt \
	  | tee $(WORK_HOME)/reports/$(REPAIR)/obm_units.txt
	@for unit in $(REPAIR_UNITS); do \
	  grep -q "\.$$unit " $(WORK_HOME)/reports/$(REPAIR)/obm_units.txt \
	    || { echo "synth-repair: unit $$unit was not kept"; exit 1; }; done

# Repair block through the stock flow to a routed layout, with 2 analysis slots
pnr-repair:
	@echo "pnr-repair: 128 memories, 2 slots, 256 fuse words"
	$(ORFS) $(REPAIR_PNR_ARGS)
	@echo "pnr-repair: timing of the routed layout at the slow and fast corners"
	$(ORFS) $(REPAIR_PNR_ARGS) RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  OBM_DESIGN=6_final.odb OBM_DESIGN_SDC=6_final.sdc OBM_PLACED=1 OBM_RESETS=rst_ni run 2>&1 \
	  | $(STA_NOISE) > $(WORK_HOME)/reports/$(REPAIR_PNR)/obm_timing.txt
	@echo "pnr-repair: sign-off figures"
	python3 report_pnr.py $(WORK_HOME)/logs/$(REPAIR_PNR) $(WORK_HOME)/reports/$(REPAIR_PNR)

# Sign-off figures of the repair layout already in WORK_HOME, without running the flow
pnr-repair-report:
	python3 report_pnr.py $(WORK_HOME)/logs/$(REPAIR_PNR) $(WORK_HOME)/reports/$(REPAIR_PNR)

# Logic BIST block at 256 chains: netlist, timing by path group, cells and flops per unit
synth-lbist:
	@echo "synth-lbist: 256 chains, RING_W 64, MISR_W 64, 8 inputs, 8 signatures"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_lbist.mk synth
	@echo "synth-lbist: timing at the slow and fast corners"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_lbist.mk RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  OBM_DESIGN=1_synth.odb OBM_DESIGN_SDC=1_synth.sdc OBM_PLACED=0 OBM_RESETS=rst_ni run 2>&1 \
	  | $(STA_NOISE) > $(WORK_HOME)/reports/$(LBIST)/obm_synth_timing.txt
	grep -A12 '^max_delay/setup group\|^min_delay/hold group\|^worst slack\|^tns' \
	  $(WORK_HOME)/reports/$(LBIST)/obm_synth_timing.txt
	@echo "synth-lbist: cells and flops per unit"
	python3 report_area.py units $(WORK_HOME)/reports/$(LBIST)/synth_stat.txt \
	  | tee $(WORK_HOME)/reports/$(LBIST)/obm_units.txt
	@for unit in $(LBIST_UNITS); do \
	  grep -q "\.$$unit " $(WORK_HOME)/reports/$(LBIST)/obm_units.txt \
	    || { echo "synth-lbist: unit $$unit was not kept"; exit 1; }; done

# Logic BIST block through the stock flow to a routed layout, same configuration
pnr-lbist:
	@echo "pnr-lbist: 256 chains, RING_W 64, MISR_W 64, 8 inputs, 8 signatures"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_lbist.mk
	@echo "pnr-lbist: timing of the routed layout at the slow and fast corners"
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/config_lbist.mk RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  OBM_DESIGN=6_final.odb OBM_DESIGN_SDC=6_final.sdc OBM_PLACED=1 OBM_RESETS=rst_ni run 2>&1 \
	  | $(STA_NOISE) > $(WORK_HOME)/reports/$(LBIST)/obm_timing.txt
	@echo "pnr-lbist: sign-off figures"
	python3 report_pnr.py $(WORK_HOME)/logs/$(LBIST) $(WORK_HOME)/reports/$(LBIST)

# Sign-off figures of the logic BIST layout already in WORK_HOME, without running the flow
pnr-lbist-report:
	python3 report_pnr.py $(WORK_HOME)/logs/$(LBIST) $(WORK_HOME)/reports/$(LBIST)
