# Leaf of a unit, laid out alone as a macro of that unit. The caller names it
# <unit>_<leaf> in DESIGN_NICKNAME, as the flow's BLOCKS expects.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# The platform's block grid leaves the M4 power pins of the macros open
# (PSM-0069). This grid connects them to the M5 straps, the power pins of the
# block for the M6 straps of the unit.
export PDN_TCL           = $(HL_ROOT)/syn/pdn_block.tcl
export MAX_ROUTING_LAYER = M5

# The final timing run writes the early arrivals of the block
# (syn/block_early.tcl)
export HL_BLOCK = 1

# Four routing layers instead of six
HL_CORE_UTILIZATION_BLOCK = 35
export CORE_UTILIZATION  = $(or $(HL_CORE_UTILIZATION_$(DESIGN_NAME)),$(HL_CORE_UTILIZATION_BLOCK))
