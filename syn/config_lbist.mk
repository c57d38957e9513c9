# Logic BIST block on ASAP7 at 256 chains (make synth-lbist, make pnr-lbist)

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = obm_lbist_top
export DESIGN_NICKNAME ?= osier_lbist

# Shipped RTL without checkers
RTL_FILES := $(filter-out %_chk.sv,$(shell grep -v '^\s*//' $(REPO_DIR)/rtl/obm_lbist.f))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(RTL_FILES))
export SDC_FILE      = $(SYN_DIR)/constraint_lbist.sdc

# Configuration of the logic BIST block's timing and area targets
export VERILOG_TOP_PARAMS = NUM_CHAINS 256 RING_W 64 MISR_W 64 NUM_INPUTS 8 NUM_SIGS 8 DET_EN 1

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Keep the six units and flatten everything below them, for cells and flops per unit
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES      = obm_lbist_apb$$obm_lbist_top.u_apb \
                                 obm_lbist_session$$obm_lbist_top.u_session \
                                 obm_lbist_seq$$obm_lbist_top.u_seq \
                                 obm_lbist_stream$$obm_lbist_top.g_stream.u_stream \
                                 obm_lbist_decomp$$obm_lbist_top.u_decomp \
                                 obm_lbist_compact$$obm_lbist_top.u_compact

# Corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Platform adder map off
export ADDER_MAP_FILE :=

# Floorplan and placement, as the other two blocks' layouts. The 512 chain ports and the
# 100 others need a perimeter of about 90 um at the pin pitch, which this area gives.
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Hold repair margin (ps), as the main block's layout
export HOLD_SLACK_MARGIN = 25
