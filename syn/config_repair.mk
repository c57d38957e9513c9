# Repair block on ASAP7, 128 memories of mixed geometry (make synth-repair, make pnr-repair)

# The layout takes 2 analysis slots, which keeps it under 40,000 cells. Synthesis takes 8.
OBR_SLOTS ?= 8

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = obm_repair_synth_top
export DESIGN_NICKNAME ?= osier_repair

# Shipped RTL without checkers, the ASAP7 RAM mapping and the synthesis top
RTL_FILES := $(filter-out %_chk.sv,$(shell grep -v '^\s*//' $(REPO_DIR)/rtl/obm_repair.f))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(RTL_FILES)) \
                       $(SYN_DIR)/asap7/obm_sram_1rw.sv \
                       $(SYN_DIR)/obm_repair_synth_top.sv
export SDC_FILE      = $(SYN_DIR)/constraint_repair.sdc

export VERILOG_TOP_PARAMS = NUM_SLOTS $(OBR_SLOTS) FUSE_WORDS 256 CHAIN_DIV 4

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Keep the six units and flatten everything below them, for cells and flops per unit
OBR_UNIT_PATH := obm_repair_synth_top.u_top
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES      = obm_repair_analyzer$$$(OBR_UNIT_PATH).u_analyzer \
                                 obm_repair_table$$$(OBR_UNIT_PATH).u_table \
                                 obm_fuse_ctrl$$$(OBR_UNIT_PATH).u_fuse_ctrl \
                                 obm_repair_loader$$$(OBR_UNIT_PATH).u_loader \
                                 obm_repair_chain$$$(OBR_UNIT_PATH).u_chain \
                                 obm_repair_apb$$$(OBR_UNIT_PATH).u_apb

# Table RAM, 128 rows of 71 bits on two banks of three 64x25 macros
OBR_MACROS := fakeram7_64x25
export ADDITIONAL_LEFS = $(foreach m,$(OBR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(OBR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Platform adder map off
export ADDER_MAP_FILE :=

# Floorplan and placement, as the reduced layout of the main block
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Hold repair margin (ps). The register-to-macro write data and address paths of the table
# start with a few ps of hold slack, and detailed routing can take 35 ps more from them than
# global routing estimated. At 60 ps the clock-tree step reached the resizer's buffer limit
# with 5,443 hold buffers.
export HOLD_SLACK_MARGIN = 40
