# Leaf of a hierarchical unit, laid out alone and used as a macro by the unit
# (HL_BLOCKS_<unit> in config.mk). DESIGN_NAME is the leaf and DESIGN_NICKNAME
# <unit>_<leaf>, as the flow's BLOCKS expects.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# The unit runs its M6 straps over the block and connects them to its M5
# straps, so the block power grid ends at M5 and its routing does too.
export PDN_TCL           = $(HL_ROOT)/syn/pdn_block.tcl
export MAX_ROUTING_LAYER = M5

# Four routing layers instead of six
HL_CORE_UTILIZATION_BLOCK = 35
export CORE_UTILIZATION  = $(or $(HL_CORE_UTILIZATION_$(DESIGN_NAME)),$(HL_CORE_UTILIZATION_BLOCK))
