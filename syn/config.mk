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
# hl_qrd_core: with 4 um between block macros the power grid leaves a piece of
# standard-cell row in a corner between four blocks unconnected (PDN-0179)
HL_MACRO_PLACE_HALO_hl_qrd_core = 3 3
# hl_kbest: the hold repair puts thousands of buffers at the block input pins;
# 10 um channels between the macros leave room for their wires
HL_MACRO_PLACE_HALO_hl_kbest = 5 5
export MACRO_PLACE_HALO = $(or $(HL_MACRO_PLACE_HALO_$(DESIGN_NAME)),2 2)
export GDS_ALLOW_EMPTY  = fake.*

# HIERARCHICAL UNITS
# A unit too large for one layout run (about 40,000 cells) lists leaf modules
# that are laid out first, each once, from syn/block.mk. Every instance of a
# leaf is then a macro in the unit. A leaf takes the build parameters of the
# unit and its own defaults, so those defaults must match its instances.
# syn/strip_params.py stops the unit's synthesis where they do not.
# hl_llr: the glue keeps the rest of hl_llr_tree, hl_llr_pack and the delay
# lines
HL_BLOCKS_hl_llr = hl_llr_axis hl_llr_bias
# hl_qrd_post: the glue keeps the input rounding, the tone buffers and their
# register file
HL_BLOCKS_hl_qrd_post = hl_qrd_post_solve hl_qrd_post_smat hl_qrd_post_snr
# hl_qrd_core: the CORDIC units and one module per column step. The layout is
# at two streams, so hl_qrd_step2 and hl_qrd_step3 are not built.
HL_BLOCKS_hl_qrd_core = hl_cordic_rot hl_cordic_vec hl_qrd_step0 hl_qrd_step1
# hl_kbest: the glue keeps the rest of the root hl_enum and of hl_kbest_level,
# the delay lines and 13 register files. The root hl_enum has one window with
# the far half (hl_enum_window) and one without (hl_enum_window_nofar). The
# windows inside hl_enum_child have other parameters and stay in that block.
HL_BLOCKS_hl_kbest = hl_enum_child hl_kbest_const hl_enum_window \
                     hl_enum_window_nofar hl_kbest_merge hl_kbest_resid
# Blocks in layout and clock measurement only
export BLOCKS ?= $(if $(filter pnr clock,$(FLOW_VARIANT)),$(HL_BLOCKS_$(DESIGN_NAME)))

# Block timing models per corner. The corner lists below read them in place
# of the <block>_typ.lib that the flow adds, which is a copy of the WC model.
HL_BLOCK_LIBS = $(foreach b,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(b)/$(FLOW_VARIANT)/$(b)_$(1).lib)
# Unit grid with M6 straps over the blocks
ifneq ($(BLOCKS),)
export PDN_TCL = $(HL_ROOT)/syn/pdn_blocks.tcl
endif

# INTERFACE CLOCK
# The ports of a layout run are timed against the clock arrival at a clock pin
# of the partition (syn/constraints.sdc). make pnr-clock PNR_UNIT=<unit>
# [PNR_BLOCK=<block>] prints the figures after clock tree synthesis without
# timing repair: the pin nearest the earliest arrival at both corners, the
# spread from it to the latest arrival, and the earliest arrival at either
# corner. In a unit a block clock pin counts with the registers behind it, and
# a block pin used as the reference has an offset to the earliest of them for
# the hold launch. A layout run of a partition without figures stops in its
# SDC. Each source line gives the earliest to latest arrival at WC and at BC.
# hl_ctl: 123.1 to 138.5 ps and 66.5 to 77.2 ps
HL_CLOCK_PIN_hl_ctl    = count_reg[80]$$_SDFFE_PP0P_/CLK
HL_CLOCK_SPREAD_hl_ctl = 7
HL_CLOCK_EARLY_hl_ctl  = 66
# hl_csi: 143.8 to 173.0 ps and 87.4 to 110.6 ps
HL_CLOCK_PIN_hl_csi    = slot_reg[434]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_csi = 15
HL_CLOCK_EARLY_hl_csi  = 87
# hl_out: 171.0 to 225.7 ps and 105.8 to 162.6 ps
HL_CLOCK_PIN_hl_out    = slot_reg[0][127]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_out = 47
HL_CLOCK_EARLY_hl_out  = 105
# hl_tbuf: 259.6 to 494.2 ps and 184.3 to 399.3 ps
HL_CLOCK_PIN_hl_tbuf    = g_bank[1].u_rram.g_macro[0].g_small.u_ram/clk
HL_CLOCK_SPREAD_hl_tbuf = 220
HL_CLOCK_EARLY_hl_tbuf  = 184
# hl_rot: 202.4 to 294.3 ps and 133.0 to 215.4 ps
HL_CLOCK_PIN_hl_rot    = sum_reg[27]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_rot = 80
HL_CLOCK_EARLY_hl_rot  = 132
# hl_lin: 303.4 to 354.9 ps and 206.2 to 265.6 ps. The pin is the earliest at
# BC and 9.1 ps behind the earliest at WC.
HL_CLOCK_PIN_hl_lin    = u_bsub.g_est[0].u_est.gmax_reg[44]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_lin = 48
HL_CLOCK_EARLY_hl_lin  = 206
# hl_llr_bias: 192.1 to 228.1 ps and 121.0 to 152.0 ps
HL_CLOCK_PIN_hl_llr_bias    = pp_lo_reg[219]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_llr_bias = 24
HL_CLOCK_EARLY_hl_llr_bias  = 121
# hl_qrd_step0: 293.0 to 380.6 ps and 193.3 to 263.8 ps
HL_CLOCK_PIN_hl_qrd_step0    = u_step.u_cols.g_ram.u_ram.g_macros.g_macro[0].u_rf/rclk
HL_CLOCK_SPREAD_hl_qrd_step0 = 77
HL_CLOCK_EARLY_hl_qrd_step0  = 193
# hl_llr_axis: 241.2 to 287.4 ps and 162.6 to 202.9 ps
HL_CLOCK_PIN_hl_llr_axis    = dl_s2_reg[46]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_llr_axis = 31
HL_CLOCK_EARLY_hl_llr_axis  = 162

# hl_qrd_post_solve: 210.9 to 262.9 ps and 137.1 to 179.9 ps
HL_CLOCK_PIN_hl_qrd_post_solve    = rinv_reg[23]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_qrd_post_solve = 40
HL_CLOCK_EARLY_hl_qrd_post_solve  = 137
# hl_qrd_post_smat: 120.1 to 143.5 ps and 72.9 to 91.2 ps
HL_CLOCK_PIN_hl_qrd_post_smat    = square_reg[49]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_qrd_post_smat = 12
HL_CLOCK_EARLY_hl_qrd_post_smat  = 72
# hl_qrd_post_snr: 213.4 to 262.1 ps and 141.2 to 179.1 ps
HL_CLOCK_PIN_hl_qrd_post_snr    = u_sinr_s.m3_reg[7]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_qrd_post_snr = 36
HL_CLOCK_EARLY_hl_qrd_post_snr  = 141

# hl_enum_window: 137.7 to 166.7 ps and 73.0 to 96.1 ps
HL_CLOCK_PIN_hl_enum_window    = bound_o[19]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_enum_window = 19
HL_CLOCK_EARLY_hl_enum_window  = 72
# hl_enum_window_nofar: 128.5 to 153.9 ps and 69.3 to 90.6 ps
HL_CLOCK_PIN_hl_enum_window_nofar    = u_window.dq_o[91]$$_SDFF_PP1_/CLK
HL_CLOCK_SPREAD_hl_enum_window_nofar = 18
HL_CLOCK_EARLY_hl_enum_window_nofar  = 69

# hl_kbest_resid: 126.1 to 162.5 ps and 78.9 to 107.5 ps
HL_CLOCK_PIN_hl_kbest_resid    = prod_c1_reg[25]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_kbest_resid = 21
HL_CLOCK_EARLY_hl_kbest_resid  = 78
# hl_kbest_merge: 147.7 to 179.2 ps and 93.0 to 120.4 ps
HL_CLOCK_PIN_hl_kbest_merge    = hold_reg[113]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_kbest_merge = 19
HL_CLOCK_EARLY_hl_kbest_merge  = 93

# hl_cordic_vec: 159.3 to 190.9 ps and 103.5 to 130.6 ps
HL_CLOCK_PIN_hl_cordic_vec    = x_reg[2][9]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_cordic_vec = 20
HL_CLOCK_EARLY_hl_cordic_vec  = 103

# hl_cordic_rot: 163.2 to 210.0 ps and 105.2 to 143.9 ps
HL_CLOCK_PIN_hl_cordic_rot    = u_reg[1][11]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_cordic_rot = 34
HL_CLOCK_EARLY_hl_cordic_rot  = 105

# hl_enum_child: 194.1 to 230.8 ps and 125.0 to 154.4 ps
HL_CLOCK_PIN_hl_enum_child    = u_enum.u_axis_q.g_near_only.u_window.u_window.dq_o[9]$$_SDFF_PP1_/CLK
HL_CLOCK_SPREAD_hl_enum_child = 25
HL_CLOCK_EARLY_hl_enum_child  = 124

# hl_qrd_step1: 286.3 to 367.4 ps and 201.5 to 253.3 ps
HL_CLOCK_PIN_hl_qrd_step1    = u_step.u_side.g_ram.u_ram.g_macros.g_macro[0].u_rf/rclk
HL_CLOCK_SPREAD_hl_qrd_step1 = 74
HL_CLOCK_EARLY_hl_qrd_step1  = 201
# hl_kbest_const: 249.2 to 318.9 ps and 167.8 to 230.3 ps
HL_CLOCK_PIN_hl_kbest_const    = rdiag_c1_reg[3]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_kbest_const = 55
HL_CLOCK_EARLY_hl_kbest_const  = 167

# hl_qrd_post: 365.2 to 604.2 ps and 243.5 to 395.5 ps. The reference is the
# clock pin of hl_qrd_post_smat, whose earliest register is 61.2 ps behind it
# at BC.
HL_CLOCK_PIN_hl_qrd_post    = u_smat/clk
HL_CLOCK_SPREAD_hl_qrd_post = 330
HL_CLOCK_EARLY_hl_qrd_post  = 243
HL_CLOCK_OFFSET_hl_qrd_post = 61

# hl_llr: 523.8 to 774.8 ps and 367.8 to 584.0 ps
HL_CLOCK_PIN_hl_llr    = on_q_reg[5]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_llr = 221
HL_CLOCK_EARLY_hl_llr  = 367

# hl_kbest: 527.9 to 812.1 ps and 377.9 to 594.9 ps. The reference is the
# clock pin of an hl_kbest_resid block, whose earliest register is 60.8 ps
# behind it at BC.
HL_CLOCK_PIN_hl_kbest    = g_level[1].u_level.g_parent[0].u_resid/clk
HL_CLOCK_SPREAD_hl_kbest = 370
HL_CLOCK_EARLY_hl_kbest  = 377
HL_CLOCK_OFFSET_hl_kbest = 60

# hl_qrd_core: 900.4 to 1,638.9 ps and 649.5 to 1,224.2 ps. The reference is
# the clock pin of a rotation block, whose earliest register is 76.3 ps behind
# it.
HL_CLOCK_PIN_hl_qrd_core    = g_step[0].g_phase_rot[0].u_rot/clk
HL_CLOCK_SPREAD_hl_qrd_core = 837
HL_CLOCK_EARLY_hl_qrd_core  = 649
HL_CLOCK_OFFSET_hl_qrd_core = 76

# Ideal clock edge in synthesis and in the clock measurement
export HL_CLOCK_PIN    = $(if $(filter pnr,$(FLOW_VARIANT)),$(HL_CLOCK_PIN_$(DESIGN_NAME)))
export HL_CLOCK_SPREAD = $(HL_CLOCK_SPREAD_$(DESIGN_NAME))
export HL_CLOCK_EARLY  = $(HL_CLOCK_EARLY_$(DESIGN_NAME))
export HL_CLOCK_OFFSET = $(HL_CLOCK_OFFSET_$(DESIGN_NAME))
export HL_CLOCK_IDEAL  = $(if $(filter pnr,$(FLOW_VARIANT)),,1)

# CORNERS
# Synthesis maps to WC, and layout checks setup and hold at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(filter-out $(call HL_BLOCK_LIBS,typ),$(ADDITIONAL_LIBS)) \
                      $(call HL_BLOCK_LIBS,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(call HL_BLOCK_LIBS,typ),$(ADDITIONAL_LIBS)) \
                      $(call HL_BLOCK_LIBS,BC)

# SYNTHESIS
# The generic ABC pass of yosys synth (scorr and fraig on the flat netlist)
# does not finish on the datapath units. The flow's own ABC mapping still runs.
export SYNTH_ARGS ?= -noabc
# Full-adder extraction takes half the synthesis time and maps to the weak
# HAxp5 and FAx1 cells. ABC maps the adders instead.
export ADDER_MAP_FILE =

# FLOORPLAN AND PLACEMENT
# CORE_UTILIZATION counts the macro area, and the core is square. A unit whose
# core at 45% is too small for its macros or pins, or spreads its glue thin
# among its blocks, has its own figure.
# hl_out: its four register files with their halos are 49.4 um in a row, wider
# than the core at 45% (MPL-0004)
HL_CORE_UTILIZATION_hl_out = 35
# hl_rot: 3,460 pins do not fit the die edge at 45% (PPL-0024)
HL_CORE_UTILIZATION_hl_rot = 30
# hl_llr: at 45% the glue cells cover only 7% of the core, which stretches the
# clock tree of the glue registers
HL_CORE_UTILIZATION_hl_llr = 60
# hl_qrd_core: the 22 blocks take nearly all of the area (147,290 um2), and
# the glue would spread as thin as in hl_llr
HL_CORE_UTILIZATION_hl_qrd_core = 60
# hl_qrd_post: at 45% the standard cells fill only 6% of the core
HL_CORE_UTILIZATION_hl_qrd_post = 60
# hl_kbest: at 45% global routing overflowed on M4 to M7 around the blocks
HL_CORE_UTILIZATION_hl_kbest = 40
export CORE_UTILIZATION ?= $(or $(HL_CORE_UTILIZATION_$(DESIGN_NAME)),45)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT  = 100

# CLOCK PORT
# The pin placer puts clk near a corner of these dies, far from the tree root
# at the centre. syn/io_clk_left.tcl fixes it at the middle of the left edge.
# hl_tbuf: about 170 um of clock wire from a corner (126 ps at BC)
HL_IO_CONSTRAINTS_hl_tbuf = $(HL_ROOT)/syn/io_clk_left.tcl
# hl_kbest: 277 ps of clock wire at BC from a corner, 117 ps from the left edge
HL_IO_CONSTRAINTS_hl_kbest = $(HL_ROOT)/syn/io_clk_left.tcl
# hl_qrd_post: 163 ps of clock wire at BC from a corner
HL_IO_CONSTRAINTS_hl_qrd_post = $(HL_ROOT)/syn/io_clk_left.tcl
export IO_CONSTRAINTS = $(HL_IO_CONSTRAINTS_$(DESIGN_NAME))

# PIN SPACING
# hl_kbest: global routing overflowed within 20 um of the upper half of the
# left edge, on input nets and their hold buffers (GRT-0116). The pin placer
# sets pins two tracks apart by default, so its 1,575 inputs fit into about
# 150 um of edge. With 0.5 um between pins the 1,966 pins take 78 % of the
# 2,508 positions, on every edge. The unit still fails global routing, now
# next to hl_kbest_const in the lower right corner (total overflow 2,422),
# where 343 input pins face the block across a strip of about 4 um.
HL_PLACE_PINS_ARGS_hl_kbest = -min_distance 0.5
export PLACE_PINS_ARGS = $(HL_PLACE_PINS_ARGS_$(DESIGN_NAME))

# MACRO FENCE
# hl_kbest: the macro placer put hl_kbest_const about 4 um from two die edges,
# and the nets of the pins on those edges overflowed in that strip. Its macros
# are kept 25 um inside the core: the placer gets the fence as a goal
# (syn/macro_fence.tcl), which it does not always meet, and
# syn/macro_inset.tcl then shifts every macro inside it.
HL_MACRO_FENCE_hl_kbest = 25
export HL_MACRO_FENCE       = $(HL_MACRO_FENCE_$(DESIGN_NAME))
export PRE_MACRO_PLACE_TCL  = $(if $(HL_MACRO_FENCE),$(HL_ROOT)/syn/macro_fence.tcl)
export POST_MACRO_PLACE_TCL = $(if $(HL_MACRO_FENCE),$(HL_ROOT)/syn/macro_inset.tcl)

# HOLD REPAIR
# The flow repairs hold on estimated parasitics and not after detailed
# routing. With a margin of 10 ps the extracted BC hold of hl_tbuf came out
# 25.6 ps below it, so the margin is 30 ps.
# hl_qrd_core: with 30 ps its extracted routing came out 48.4 ps (WC, an
# input to a glue register) and 33.9 ps (BC, a register-file address) below
# the margin.
HL_HOLD_SLACK_MARGIN_hl_qrd_core = 70
# hl_llr: with 30 ps the glue missed BC hold by 25.4 ps once routed
HL_HOLD_SLACK_MARGIN_hl_llr = 70
export HOLD_SLACK_MARGIN = $(or $(HL_HOLD_SLACK_MARGIN_$(DESIGN_NAME)),30)
# repair_timing stops the flow (RSZ-0060) once its buffers reach 20% of the
# instances. syn/repair_limit.tcl passes the unit's own limit to both timing
# repairs, and repair_timing accepts at most 100%.
# hl_out: llr_data_i and llr_ctx_i go straight into register files with 50 ps
# of hold time, behind about 130 ps of insertion delay
HL_MAX_BUFFER_PERCENT_hl_out = 80
# hl_rot: about 750 input bits registered behind about 280 ps (WC) of
# insertion delay
HL_MAX_BUFFER_PERCENT_hl_rot = 35
# hl_tbuf: each of its 588 staged write flops feeds a macro of both banks,
# and the macro clock pins sit later in the tree than the flops
HL_MAX_BUFFER_PERCENT_hl_tbuf = 100
# hl_qrd_post: a ceiling only. Its input flops and register files sit deep in
# the clock tree.
HL_MAX_BUFFER_PERCENT_hl_qrd_post = 100
# hl_llr: with the 70 ps margin and the early delays of its blocks the repair
# after CTS reached the default limit at 4,736 buffers (RSZ-0060). The inputs
# of hl_llr_axis hold their data 131 ps behind a block clock pin that the
# tree reaches about 70 ps after the glue registers.
HL_MAX_BUFFER_PERCENT_hl_llr = 60
# hl_qrd_step0: about 2,100 input bits registered straight off the ports,
# behind a tree balanced against three register files. hl_qrd_step1 has the
# same structure.
HL_MAX_BUFFER_PERCENT_hl_qrd_step0 = 35
HL_MAX_BUFFER_PERCENT_hl_qrd_step1 = 35
export HL_MAX_BUFFER_PERCENT = $(HL_MAX_BUFFER_PERCENT_$(DESIGN_NAME))
export PRE_CTS_TCL          = $(HL_ROOT)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HL_ROOT)/syn/repair_limit.tcl

# CLOCK WIRES
# hl_qrd_post: clock tree synthesis takes its wire limit from WC and leaves the
# six register-file clock pins on one unbuffered net of about 150 um.
# syn/repair_limit.tcl repairs the clock nets again to 80 um once the tree is
# built.
HL_CLOCK_MAX_WIRE_hl_qrd_post = 80
export HL_CLOCK_MAX_WIRE = $(HL_CLOCK_MAX_WIRE_$(DESIGN_NAME))

# CLOCK TREE
# A unit keeps the flow's default and balances its glue registers against the
# clock tree inside each block, because the input registers of a block sit
# behind that tree.
# hl_llr: with the automatic clustering (4 pins within 224 um) the H-tree of
# its 11 macro clock pins takes over 15 minutes. Groups of 2 within 50 um
# take seconds.
HL_CTS_ARGS_hl_llr = -sink_clustering_enable -repair_clock_nets \
                     -macro_clustering_size 2 -macro_clustering_max_diameter 50
export CTS_ARGS = $(HL_CTS_ARGS_$(DESIGN_NAME))

# GLOBAL ROUTE
# hl_qrd_step0: a hold buffer on a register-file read address stops the
# incremental global route with GRT-0183, a router fault. The block skips the
# repairs after global route, so those endpoints keep only the margin of the
# repair after CTS and can miss BC hold once routed.
HL_SKIP_INCREMENTAL_REPAIR_hl_qrd_step0 = 1
export SKIP_INCREMENTAL_REPAIR = $(or $(HL_SKIP_INCREMENTAL_REPAIR_$(DESIGN_NAME)),0)

# LEGALIZATION
# hl_tbuf: clock and hold buffers land deep in the macro rows, beyond the
# legalizer's default window (DPL-0036). At 60 um, 132 hold buffers on the
# staged write data find no site.
HL_DPL_MAX_DISPLACEMENT_hl_tbuf = 150
# hl_kbest: the hold repair after CTS put 4,162 buffers on 1,125 endpoints,
# and 121 of them found no site within the default window (DPL-0036).
HL_DPL_MAX_DISPLACEMENT_hl_kbest = 150
# hl_qrd_core: two clock tree load cells of the glue found no site in the
# default window between the block macros
HL_DPL_MAX_DISPLACEMENT_hl_qrd_core = 150
export HL_DPL_MAX_DISPLACEMENT = $(HL_DPL_MAX_DISPLACEMENT_$(DESIGN_NAME))
