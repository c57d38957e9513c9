# Osier-MBIST on ASAP7, reduced 4-array build kept per unit for the size report

export DESIGN_NICKNAME = osier_units

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export VERILOG_TOP_PARAMS = REDUCED 1

export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
