# Osier-MBIST on ASAP7, reduced 4-array build for layout (make pnr)

export DESIGN_NICKNAME = osier_pnr

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export VERILOG_TOP_PARAMS = REDUCED 1

export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hold repair margin (ps). Hold is repaired after clock-tree synthesis and after global
# routing on estimated parasitics. The routed wires then added up to 12 ps of hold
# violation at the fast corner on register-to-macro write-data paths, which no stage
# after detailed routing repairs. Repairing to this margin covers that shift.
export HOLD_SLACK_MARGIN = 25
