# Osier-MBIST on ASAP7, full 128-array build (make synth)

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = obm_synth_top
export DESIGN_NICKNAME ?= osier_full

# Shipped RTL without checkers, the ASAP7 RAM mapping and the synthesis top
RTL_FILES := $(filter-out %_chk.sv,$(shell grep -v '^\s*//' $(REPO_DIR)/rtl/obm.f))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(RTL_FILES)) \
                       $(SYN_DIR)/asap7/obm_sram_1rw.sv \
                       $(SYN_DIR)/obm_synth_top.sv
export SDC_FILE      = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# RAM macros
OBM_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
              fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(OBM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(OBM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Platform adder map off
export ADDER_MAP_FILE :=
