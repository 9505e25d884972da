HL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# TOP AND PARAMETERS
export PLATFORM    = asap7
export DESIGN_NAME ?= hl_mimo
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export K_MAX       ?= 16
export MAX_STREAMS ?= 4
export MAX_RX      ?= 4
export BANK_TONES  ?= 2048

# slang ignores a parameter that the selected top does not declare
export HL_EXTRA_PARAMS ?=
export VERILOG_TOP_PARAMS = K_MAX $(K_MAX) MAX_STREAMS $(MAX_STREAMS) \
                            MAX_RX $(MAX_RX) BANK_TONES $(BANK_TONES) $(HL_EXTRA_PARAMS)

# SOURCES
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_FILES       = $(addprefix $(HL_ROOT)/,$(filter %.v,$(shell cat $(HL_ROOT)/rtl/hl_mimo.f)))
export VERILOG_INCLUDE_DIRS = $(HL_ROOT)/rtl/include
export SDC_FILE            = $(HL_ROOT)/syn/constraints.sdc

# MACROS
HL_MACROS = fakeram7_2048x39 fakeram7_256x34 fakeregfile_64x64
export ADDITIONAL_LEFS  = $(foreach m,$(HL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(HL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
# Synthesis maps to the slow corner; layout checks setup and hold at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
# The generic ABC pass inside yosys synth runs scorr and fraig on the whole
# flat netlist and does not finish on the wide datapath units; the flow's own
# ABC mapping to the cell library still runs.
export SYNTH_ARGS ?= -noabc
# Full-adder extraction takes half the synthesis time on the datapath units
# and maps to the weak HAxp5 and FAx1 cells; ABC maps the adders instead.
export ADDER_MAP_FILE =

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT  = 100
