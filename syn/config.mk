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

# HIERARCHICAL UNITS
# A unit too large for one layout run lists the leaf modules that are laid out
# first, each once, from syn/block.mk (make pnr PARTS=<unit>). The flow's
# BLOCKS then adds their abstract LEF and timing model to the unit, where
# every instance of a leaf is a macro. A leaf takes the build parameters of
# the unit and its own defaults, which must be those of its instances.
# hl_llr (reduced make synth with the hierarchy kept, 109,667 cells): two
# hl_llr_axis of 33,817 cells each and hl_llr_bias of 18,241 are blocks; the
# glue keeps the rest of hl_llr_tree (18,603), hl_llr_pack (3,191), the delay
# lines and 1,988 cells of its own.
HL_BLOCKS_hl_llr = hl_llr_axis hl_llr_bias
# hl_qrd_post (the same synthesis, 82,913 cells): hl_qrd_post_solve of 25,425
# cells, hl_qrd_post_smat of 14,037 and hl_qrd_post_snr of 28,088 are blocks,
# one instance each; the glue keeps the input rounding, the tone buffers and
# their register file, 15,363 cells.
HL_BLOCKS_hl_qrd_post = hl_qrd_post_solve hl_qrd_post_smat hl_qrd_post_snr
# hl_qrd_core (the same synthesis before its CORDIC units moved up, 370,449
# cells): the CORDIC units are instances of the unit itself, so its 16
# hl_cordic_rot (14,893 cells each) and 4 hl_cordic_vec (12,883) are blocks,
# and so is each column step, a module per step value. The synthesis of the
# layout runs gave 31,380 cells for hl_qrd_step0, 26,214 for hl_qrd_step1 and
# 21,134 for the glue (input norms, output assembly and delays). The layout is
# at two streams, so hl_qrd_step2 and hl_qrd_step3 are not built.
HL_BLOCKS_hl_qrd_core = hl_cordic_rot hl_cordic_vec hl_qrd_step0 hl_qrd_step1
# hl_kbest (the same synthesis, 201,189 cells, before hl_enum squared only the
# entries it keeps): the two hl_enum_child of the level, hl_kbest_const, the
# two hl_enum_window of the root hl_enum, hl_kbest_merge and the two
# hl_kbest_resid are blocks. The block syntheses of the layout runs, on the
# current RTL, give 19,578 cells for hl_enum_child, 37,910 for
# hl_kbest_const, 3,366 for hl_enum_window, 8,775 for hl_kbest_merge and
# 4,843 for hl_kbest_resid. The glue keeps the rest of the root hl_enum and
# of hl_kbest_level and the delay lines, 39,502 cells and 13 register files
# in the synthesis of the unit. The hl_enum_window inside hl_enum_child have
# other parameters and stay in that block.
HL_BLOCKS_hl_kbest = hl_enum_child hl_kbest_const hl_enum_window hl_kbest_merge \
                     hl_kbest_resid
# Only the layout runs (FLOW_VARIANT pnr) and the clock measurement of a unit
# (FLOW_VARIANT clock) use blocks; synthesis and timing of the unit stay flat.
export BLOCKS ?= $(if $(filter pnr clock,$(FLOW_VARIANT)),$(HL_BLOCKS_$(DESIGN_NAME)))

# A block has a timing model per corner, <block>_WC.lib and <block>_BC.lib,
# which the corner lists below read in place of the <block>_typ.lib that the
# flow adds to ADDITIONAL_LIBS. That file is a copy of the WC model, kept for
# the flow's rules; the unit's synthesis takes its blocks as black boxes from
# the RTL instead (syn/synth.mk).
HL_BLOCK_LIBS = $(foreach b,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(b)/$(FLOW_VARIANT)/$(b)_$(1).lib)
ifneq ($(BLOCKS),)
export PDN_TCL = $(HL_ROOT)/syn/pdn_blocks.tcl
endif

# INTERFACE CLOCK
# The ports of a layout run are timed against the clock arrival at a register
# clock pin of its own tree (syn/constraints.sdc). make pnr-clock
# PNR_UNIT=<unit> [PNR_BLOCK=<block>] measures it after clock tree synthesis
# without timing repair and prints the three figures of a partition:
# HL_CLOCK_PIN, the pin nearest the earliest arrival at both corners,
# HL_CLOCK_SPREAD, from that pin to the latest arrival at either corner, and
# HL_CLOCK_EARLY, the earliest arrival at either corner. In a unit with
# blocks a block clock pin counts with the registers behind it, and as the
# reference pin it has HL_CLOCK_OFFSET, the earliest arrival inside the block
# at either corner, added to the hold launch. A layout run
# (FLOW_VARIANT pnr) of a partition without them stops in its SDC. Synthesis
# and the measurement time the ports against the ideal clock edge.
# The figures below come from make pnr-clock on the RTL of each partition as
# laid out, read from hl_clock_WC.log and hl_clock_BC.log of its clock
# variant after clock tree synthesis (earliest to latest arrival, WC and BC).
# hl_ctl: 123.1 to 138.5 ps and 66.5 to 77.2 ps
HL_CLOCK_PIN_hl_ctl    = count_reg[80]$$_SDFFE_PP0P_/CLK
HL_CLOCK_SPREAD_hl_ctl = 7
HL_CLOCK_EARLY_hl_ctl  = 66
# hl_csi: 143.8 to 173.0 ps and 87.4 to 110.6 ps
HL_CLOCK_PIN_hl_csi    = slot_reg[434]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_csi = 15
HL_CLOCK_EARLY_hl_csi  = 87
# hl_out (with the registered read side): 171.0 to 225.7 ps and 105.8 to
# 162.6 ps
HL_CLOCK_PIN_hl_out    = slot_reg[0][127]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_out = 47
HL_CLOCK_EARLY_hl_out  = 105
# hl_tbuf (with the registered read side): 259.6 to 494.2 ps and 184.3 to
# 399.3 ps. The earliest pin is the clock pin of a record macro.
HL_CLOCK_PIN_hl_tbuf    = g_bank[1].u_rram.g_macro[0].g_small.u_ram/clk
HL_CLOCK_SPREAD_hl_tbuf = 220
HL_CLOCK_EARLY_hl_tbuf  = 184
# hl_rot (with the admission timing of the registered read side): 202.4 to
# 294.3 ps and 133.0 to 215.4 ps. An earlier layout on the RTL before took
# the figures of that RTL (sum_reg[73], 61 ps, 146 ps).
HL_CLOCK_PIN_hl_rot    = sum_reg[27]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_rot = 80
HL_CLOCK_EARLY_hl_rot  = 132
# hl_lin: 303.4 to 354.9 ps and 206.2 to 265.6 ps. The pin is the earliest at
# BC and 9.1 ps behind the earliest at WC, the nearest of any pin.
HL_CLOCK_PIN_hl_lin    = u_bsub.g_est[0].u_est.gmax_reg[44]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_lin = 48
HL_CLOCK_EARLY_hl_lin  = 206
# hl_llr_bias (block of hl_llr): 192.1 to 228.1 ps and 121.0 to 152.0 ps
HL_CLOCK_PIN_hl_llr_bias    = pp_lo_reg[219]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_llr_bias = 24
HL_CLOCK_EARLY_hl_llr_bias  = 121
# hl_qrd_step0 (block of hl_qrd_core): 303.5 to 414.4 ps and 212.6 to
# 297.7 ps. The pin is the read clock of a register file.
HL_CLOCK_PIN_hl_qrd_step0    = u_step.u_cols.g_ram.u_ram.g_macro[0].u_rf/rclk
HL_CLOCK_SPREAD_hl_qrd_step0 = 101
HL_CLOCK_EARLY_hl_qrd_step0  = 212
# hl_llr_axis (block of hl_llr): 241.2 to 287.4 ps and 162.6 to 202.9 ps
HL_CLOCK_PIN_hl_llr_axis    = dl_s2_reg[46]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_llr_axis = 31
HL_CLOCK_EARLY_hl_llr_axis  = 162

# hl_qrd_post_solve (block of hl_qrd_post): 210.9 to 262.9 ps and 137.1 to
# 179.9 ps. The pin is 0.9 ps behind the earliest at BC.
HL_CLOCK_PIN_hl_qrd_post_solve    = rinv_reg[23]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_qrd_post_solve = 40
HL_CLOCK_EARLY_hl_qrd_post_solve  = 137
# hl_qrd_post_smat (block of hl_qrd_post): 120.1 to 143.5 ps and 72.9 to
# 91.2 ps
HL_CLOCK_PIN_hl_qrd_post_smat    = square_reg[49]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_qrd_post_smat = 12
HL_CLOCK_EARLY_hl_qrd_post_smat  = 72
# hl_qrd_post_snr (block of hl_qrd_post): 213.4 to 262.1 ps and 141.2 to
# 179.1 ps
HL_CLOCK_PIN_hl_qrd_post_snr    = u_sinr_s.m3_reg[7]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_qrd_post_snr = 36
HL_CLOCK_EARLY_hl_qrd_post_snr  = 141

# hl_enum_window (block of hl_kbest): 137.7 to 166.7 ps and 73.0 to 96.1 ps
HL_CLOCK_PIN_hl_enum_window    = bound_o[19]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_enum_window = 19
HL_CLOCK_EARLY_hl_enum_window  = 72

# hl_kbest_resid (block of hl_kbest): 126.1 to 162.5 ps and 78.9 to 107.5 ps
HL_CLOCK_PIN_hl_kbest_resid    = prod_c1_reg[25]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_kbest_resid = 21
HL_CLOCK_EARLY_hl_kbest_resid  = 78
# hl_kbest_merge (block of hl_kbest): 147.7 to 179.2 ps and 93.0 to 120.4 ps.
# The pin is 0.1 ps behind the earliest at BC.
HL_CLOCK_PIN_hl_kbest_merge    = hold_reg[113]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_kbest_merge = 19
HL_CLOCK_EARLY_hl_kbest_merge  = 93

# hl_cordic_vec (block of hl_qrd_core): 159.3 to 190.9 ps and 103.5 to
# 130.6 ps. The pin is 0.1 ps behind the earliest at BC.
HL_CLOCK_PIN_hl_cordic_vec    = x_reg[2][9]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_cordic_vec = 20
HL_CLOCK_EARLY_hl_cordic_vec  = 103

# hl_cordic_rot (block of hl_qrd_core): 163.2 to 210.0 ps and 105.2 to
# 143.9 ps
HL_CLOCK_PIN_hl_cordic_rot    = u_reg[1][11]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_cordic_rot = 34
HL_CLOCK_EARLY_hl_cordic_rot  = 105

# hl_enum_child (block of hl_kbest): 198.6 to 232.7 ps and 129.1 to 155.5 ps
HL_CLOCK_PIN_hl_enum_child    = u_enum.u_axis_q.u_window.dcap_o[104]$$_SDFF_PN0_/CLK
HL_CLOCK_SPREAD_hl_enum_child = 22
HL_CLOCK_EARLY_hl_enum_child  = 129

# hl_qrd_step1 (block of hl_qrd_core): 282.9 to 364.5 ps and 179.1 to
# 251.9 ps. The pin is the read clock of a register file.
HL_CLOCK_PIN_hl_qrd_step1    = u_step.u_cols.g_ram.u_ram.g_macro[0].u_rf/rclk
HL_CLOCK_SPREAD_hl_qrd_step1 = 76
HL_CLOCK_EARLY_hl_qrd_step1  = 179
# hl_kbest_const (block of hl_kbest): 249.2 to 318.9 ps and 167.8 to 230.3 ps
HL_CLOCK_PIN_hl_kbest_const    = rdiag_c1_reg[3]$$_DFF_P_/CLK
HL_CLOCK_SPREAD_hl_kbest_const = 55
HL_CLOCK_EARLY_hl_kbest_const  = 167

# hl_qrd_post: 365.2 to 604.2 ps and 243.5 to 395.5 ps, with the clock pin of
# a block counted at the registers behind it. The pin is the clock pin of
# hl_qrd_post_smat, whose earliest register sits 61.2 ps (BC) and 103.9 ps
# (WC) behind it, so the hold launch is 61 ps after the pin, 0.2 ps (BC) and
# 42.9 ps (WC) ahead of the earliest register.
HL_CLOCK_PIN_hl_qrd_post    = u_smat/clk
HL_CLOCK_SPREAD_hl_qrd_post = 330
HL_CLOCK_EARLY_hl_qrd_post  = 243
HL_CLOCK_OFFSET_hl_qrd_post = 61

# hl_llr: 523.8 to 774.8 ps and 367.8 to 584.0 ps, with the clock pin of a
# block counted at the registers behind it
HL_CLOCK_PIN_hl_llr    = on_q_reg[5]$$_DFFE_PP_/CLK
HL_CLOCK_SPREAD_hl_llr = 221
HL_CLOCK_EARLY_hl_llr  = 367

export HL_CLOCK_PIN    = $(if $(filter pnr,$(FLOW_VARIANT)),$(HL_CLOCK_PIN_$(DESIGN_NAME)))
export HL_CLOCK_SPREAD = $(HL_CLOCK_SPREAD_$(DESIGN_NAME))
export HL_CLOCK_EARLY  = $(HL_CLOCK_EARLY_$(DESIGN_NAME))
export HL_CLOCK_OFFSET = $(HL_CLOCK_OFFSET_$(DESIGN_NAME))
export HL_CLOCK_IDEAL  = $(if $(filter pnr,$(FLOW_VARIANT)),,1)

# CORNERS
# Synthesis maps to the slow corner; layout checks setup and hold at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(filter-out $(call HL_BLOCK_LIBS,typ),$(ADDITIONAL_LIBS)) \
                      $(call HL_BLOCK_LIBS,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(call HL_BLOCK_LIBS,typ),$(ADDITIONAL_LIBS)) \
                      $(call HL_BLOCK_LIBS,BC)

# SYNTHESIS
# The generic ABC pass inside yosys synth runs scorr and fraig on the whole
# flat netlist and does not finish on the wide datapath units; the flow's own
# ABC mapping to the cell library still runs.
export SYNTH_ARGS ?= -noabc
# Full-adder extraction takes half the synthesis time on the datapath units
# and maps to the weak HAxp5 and FAx1 cells; ABC maps the adders instead.
export ADDER_MAP_FILE =

# FLOORPLAN AND PLACEMENT
# CORE_UTILIZATION counts the macro area too, and the core is square. A unit
# whose core at 45% is too small for its macros or its pins gets its own
# figure here.
# hl_out: four 8.36 x 28 um register files, 49.4 um in a row with their
# halos, do not fit a 48.7 um core (MPL-0004).
# hl_rot: 3460 pins, 3412 pin positions on the 334 um die edge at 45%
# (PPL-0024); at 30% the edge has about 4,100.
# hl_llr: at 45% the core is 290 um wide and its glue cells cover only 7% of
# it, so the register clock tree of the glue ran 440 ps deep behind 180 ps of
# wire from the clock pin.
# hl_qrd_core: the footprints of its 22 blocks come to 147,290 um2 against
# 4,205 um2 of glue cells, which gives a die of about 500 um at 60%. The
# figure follows hl_llr, whose glue was spread thin at 45%. The unit has not
# been laid out yet.
# hl_qrd_post: at 45% the die was 258 um wide and its standard cells filled 6%
# of the core, and the glue flops sat 291 to 526 ps into the clock tree at BC.
HL_CORE_UTILIZATION_hl_out = 35
HL_CORE_UTILIZATION_hl_rot = 30
HL_CORE_UTILIZATION_hl_llr = 60
HL_CORE_UTILIZATION_hl_qrd_core = 60
HL_CORE_UTILIZATION_hl_qrd_post = 60
export CORE_UTILIZATION ?= $(or $(HL_CORE_UTILIZATION_$(DESIGN_NAME)),45)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT  = 100

# CLOCK TREE OF A HIERARCHICAL UNIT
# CTS balances the registers of the glue against the clock tree inside each
# block (the clock tree paths of its model, 170 to 202 ps in the routed
# hl_llr_axis at WC), which is the flow's default. The input registers of a block sit behind
# that tree, so the glue registers that feed them and the interface clock of
# the unit take the same delay. Two earlier runs of hl_llr balanced to the
# block clock pins instead (-no_insertion_delay) against an SDC that launched
# every input at a fixed 95 ps for hold, and both stopped at the hold repair.

# CLOCK PORT
# hl_tbuf: the pin placer put clk in a corner of the die, about 170 um of
# clock wire from the tree roots at the centre (126 ps at BC on the placement
# estimate before the first buffer). syn/io_clk_left.tcl fixes it at the middle
# of the left edge.
# hl_kbest: the pin placer put clk in a corner of its 339 um die, and the
# wire from the pin to the tree root at the centre took 277 ps at BC on the
# placement estimate, of 605 ps at the clock pin of hl_kbest_const. Its
# inputs, launched at 95 ps for hold, failed at 750 endpoints by up to
# 497 ps (BC), and the hold repair stopped at its buffer limit (RSZ-0060)
# after 9,685 buffers at -299 ps. With clk at the middle of the left edge, as
# in hl_tbuf, that wire takes 117 ps and the block clock pins sit 380 to
# 559 ps into the tree at BC, but the repair stopped at the limit again,
# after 9,915 buffers at -256 ps (hold TNS from -239 ns to -66 ns).
# hl_qrd_post: the pin placer put clk near a corner, 163 ps of wire at BC from
# the root of the tree.
HL_IO_CONSTRAINTS_hl_tbuf = $(HL_ROOT)/syn/io_clk_left.tcl
HL_IO_CONSTRAINTS_hl_kbest = $(HL_ROOT)/syn/io_clk_left.tcl
HL_IO_CONSTRAINTS_hl_qrd_post = $(HL_ROOT)/syn/io_clk_left.tcl
export IO_CONSTRAINTS = $(HL_IO_CONSTRAINTS_$(DESIGN_NAME))

# HOLD REPAIR
# The flow repairs hold after CTS and after global route, on estimated
# parasitics, and has no repair after detailed routing. On the extracted
# routing BC hold came out 10.6 ps (hl_lin) and 25.6 ps (hl_tbuf) below the
# 10 ps margin of that repair, so the margin is 30 ps, above the larger of
# the two differences.
export HOLD_SLACK_MARGIN = 30
# repair_timing gives up (RSZ-0060, the flow stops) once it has inserted
# buffers for 20% of the instances. hl_out writes its input ports llr_data_i
# and llr_ctx_i straight into its register-file macros (228 hold endpoints),
# whose hold time is 50 ps behind a clock insertion delay of about 130 ps; with
# the 50 ps minimum input delay the repair needs 1037 hold buffers at a margin
# of 0, where the limit stopped it at 433. hl_rot registers about 750 input
# bits behind a clock insertion delay of about 280 ps (WC) and 200 ps (BC);
# the limit stopped the repair at 4683 buffers with 19.5 ns of its 110.6 ns
# hold TNS left.
# syn/repair_limit.tcl passes the unit's own limit to both timing repairs
# (after CTS, after global route). repair_timing accepts at most 100%.
# hl_tbuf registers its write ports in 588 flops, each feeding a macro of
# both banks, and the macro clock pins sit later in the tree than the flops
# (up to 390 ps at BC on the placement estimate). The repair after CTS
# inserted 9,024 hold buffers, about as many as the unit had instances.
# hl_qrd_post registers its input ports in glue flops (side_mem, the operand
# registers) that sit 291 to 526 ps into the clock tree at BC after CTS, and
# writes them through the input rounding into its three register files,
# whose clock pins sit at up to 526 ps. Against the 95 ps hold launch of the
# SDC, 1,693 endpoints failed hold by up to 455 ps at BC. The repair was still
# gaining when the default limit stopped it (RSZ-0060) after 4,241 buffers,
# with the register-file data pins left at -398 ps. With the limit at 100%
# the repair met hold with 10,106 buffers, 6,588 of them around the register
# files in the lower left corner of the die, and global routing failed there
# with congestion (GRT-0116), so the unit is not laid out yet.
# hl_qrd_step0 registers most of its 2,231 loaded input bits straight off
# the ports, behind a clock tree that CTS balanced against its three register
# files. The repair after CTS found 2,117 hold endpoints (worst -317 ps, TNS
# -280 ns), and the 20% limit stopped it at 6,729 buffers with -159 ps left.
# At 35% it met hold with 9,784 buffers. hl_qrd_step1 has the same structure
# (2,085 endpoints, worst -265 ps, TNS -295 ns), and 35% stopped its repair
# at 9,930 buffers with -100 ps left.
HL_MAX_BUFFER_PERCENT_hl_out = 80
HL_MAX_BUFFER_PERCENT_hl_rot = 35
HL_MAX_BUFFER_PERCENT_hl_tbuf = 100
HL_MAX_BUFFER_PERCENT_hl_qrd_post = 100
HL_MAX_BUFFER_PERCENT_hl_qrd_step0 = 35
HL_MAX_BUFFER_PERCENT_hl_qrd_step1 = 35
export HL_MAX_BUFFER_PERCENT = $(HL_MAX_BUFFER_PERCENT_$(DESIGN_NAME))
export PRE_CTS_TCL          = $(HL_ROOT)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HL_ROOT)/syn/repair_limit.tcl

# CLOCK WIRES
# hl_qrd_post: clock tree synthesis left the six clock pins of its three
# register files on one unbuffered net of about 150 um from a branch buffer,
# and they sat 884 to 990 ps into the tree against 311 to 612 ps for the
# glue flops (make pnr-clock, both corners). Repaired again to 80 um after
# the tree is built, by hand on the same placement, the register files sat
# at 312 to 559 ps and no flop later than 604 ps; at 50 um the register
# files came out at 329 to 616 ps.
HL_CLOCK_MAX_WIRE_hl_qrd_post = 80
export HL_CLOCK_MAX_WIRE = $(HL_CLOCK_MAX_WIRE_$(DESIGN_NAME))

# MACRO CLOCK TREE
# hl_llr: clock tree synthesis of the unit did not finish in 15 minutes at the
# first level of the H-tree of its 11 macro clock pins, after the automatic
# clustering chose groups of 4 with a diameter of 224 um (the bisection that
# the OpenROAD project has since fixed for a sink count of one). Groups of at
# most 2 within 50 um build the tree in seconds on the same placement.
HL_CTS_ARGS_hl_llr = -sink_clustering_enable -repair_clock_nets \
                     -macro_clustering_size 2 -macro_clustering_max_diameter 50
export CTS_ARGS = $(HL_CTS_ARGS_$(DESIGN_NAME))

# hl_qrd_step0: the hold repair after global route put a buffer on the read
# address of a register file (17 endpoints, worst -15.2 ps), and the
# incremental global route then stopped on that net with GRT-0183 (heap
# underflow in 3D maze routing, a router bug). The block skips the repairs
# after global route, so these endpoints keep the margin of the repair after
# CTS only. The routed block misses BC hold by 8.3 ps at those read address
# pins.
HL_SKIP_INCREMENTAL_REPAIR_hl_qrd_step0 = 1
export SKIP_INCREMENTAL_REPAIR = $(or $(HL_SKIP_INCREMENTAL_REPAIR_$(DESIGN_NAME)),0)

# LEGALIZATION
# hl_tbuf: clock tree synthesis puts leaf buffers beside macro clock pins deep
# in a macro row, up to 35 um from a free site, beyond the legalizer's default
# window of 100 rows (DPL-0036). The same hook widened it to 60 um. With the
# registered read side and a hold margin of 30 ps, the hold repair after CTS
# put 4,744 buffers on the staged write data of the macros (worst -142.6 ps at
# a wd_in pin before repair), and 132 of them found no site within 60 um
# (DPL-0036), so the window is 150 um.
HL_DPL_MAX_DISPLACEMENT_hl_tbuf = 150
export HL_DPL_MAX_DISPLACEMENT = $(HL_DPL_MAX_DISPLACEMENT_$(DESIGN_NAME))
