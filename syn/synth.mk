SYN_DIR    := build/synth
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_ORFS    = $(MAKE) --no-print-directory -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=3
SYN_STA     = run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=hl_sta
SYN_REPORT  = python3 syn/report.py --work $(SYN_DIR)

# LAYOUT PARTITIONS
# Laid out in the reduced configuration (SYN_PARAMS_reduced below), one whole
# unit per partition. A unit that lists blocks in syn/config.mk
# (HL_BLOCKS_<unit>) is laid out hierarchically: its blocks first, then the
# unit with each block instance as a macro.
PARTS ?= hl_ctl hl_out hl_csi hl_tbuf hl_rot hl_lin hl_llr hl_qrd_post hl_kbest hl_qrd_core

.PHONY: synth synth-unit pnr $(addprefix pnr-,$(PARTS))

# UNIT
# One module alone at full size, synthesis and STA: make synth-unit UNIT=hl_llr
synth-unit:
	@mkdir -p $(SYN_DIR)
	$(SYN_ORFS) DESIGN_NAME=$(UNIT) FLOW_VARIANT=unit synth
	$(SYN_ORFS) DESIGN_NAME=$(UNIT) FLOW_VARIANT=unit $(SYN_STA) HL_STAGE=synth
	$(SYN_REPORT) synth $(UNIT) unit

# WHOLE DESIGN
# make synth times the full-size design; make synth SYN_SIZE=reduced the
# layout configuration. Each block is synthesized and timed alone, SYN_JOBS at
# a time and the largest first, then the top is synthesized with the blocks as
# black boxes, because a single yosys run of the whole design needs more
# memory than the machine has. The parameters and port widths of every block
# instance in the top are checked against the block at the settings of its own
# run (syn/strip_params.py). Blocks keep their module hierarchy through
# mapping, so that ABC maps each submodule on its own; a flat hl_qrd_core ran
# for more than three hours in ABC. Identical instances are merged into one
# module before mapping (syn/dedup_rtlil.py). A block whose stamp is newer
# than every source is not run again, so a stopped make synth goes on where it
# stopped. The netlist is made in a call of its own, because the flow's rule
# for the netlist and its SDC file names two targets, and one make call that
# needs both runs yosys twice.
#
# The timing run of each block also writes a timing model per corner, the
# earliest BC arrival at each output and its netlist after buffering
# (syn/sta.tcl). The top is timed against the models (syn/sta_join.tcl). At
# the reduced size the block netlists are also joined under the top for make
# gls, and the joined netlist is buffered and timed whole. At full size that
# buffering grew past 10 GB, so make synth-join-buffered times the top with
# the buffered block netlists instead, without buffering of its own, under a
# memory limit of SYN_JOIN_GB. A block whose buffering run does not fit in
# memory gets its models from its unbuffered netlist with OpenSTA alone
# (make synth-model UNIT=<block>), and SYN_JOIN_UNITS leaves blocks out of the
# join as black boxes. Such a join reports FAIL whatever its slack.
# The summary goes to build/synth/hl_mimo_<size>.txt.
SYN_SIZE ?= full
SYN_JOBS ?= 3
SYN_PARAMS_full =
SYN_PARAMS_reduced = MAX_STREAMS=2 MAX_RX=2 K_MAX=4 BANK_TONES=256
SYN_FLOW = $(SYN_ORFS) FLOW_VARIANT=$(SYN_SIZE) $(SYN_PARAMS_$(SYN_SIZE))
SYN_BLOCKS = hl_qrd_core hl_kbest hl_llr hl_qrd_post hl_lin hl_rot hl_tbuf hl_csi hl_ctl hl_out
SYN_NETLIST = $(CURDIR)/$(SYN_DIR)/results/asap7/$(1)/$(SYN_SIZE)/1_2_yosys.v
SYN_LOG = $(SYN_DIR)/hl_mimo_$(SYN_SIZE)
SYN_STAMP = $(SYN_DIR)/stamp/$(SYN_SIZE)
SYN_TOP = $(CURDIR)/$(SYN_DIR)/hl_mimo_top_$(SYN_SIZE).v
SYN_WHOLE_reduced = 1
SYN_JOIN_GB ?= 8
SYN_JOIN_UNITS ?= $(SYN_BLOCKS)
SYN_JOIN = run RUN_SCRIPT=$(CURDIR)/syn/sta_join.tcl RUN_LOG_NAME_STEM=hl_sta \
           OPENROAD_EXE=$(or $(shell command -v sta),sta) HL_TOP=$(SYN_TOP) HL_UNITS="$(SYN_JOIN_UNITS)"
SYN_JOIN_REPORT = $(SYN_REPORT) join $(1) $(SYN_SIZE) $(SYN_JOIN_UNITS) \
                  --left-out $(SYN_LEFT_OUT)
SYN_SRC = $(shell cat $(RTL_F) | grep '\.v$$') $(wildcard rtl/include/*.vh) \
          syn/config.mk syn/constraints.sdc syn/sta.tcl

# The -G settings that the flow gives the top of a run: a config file and the
# size variables of the run. HL_EXTRA_PARAMS is passed on because the nested
# make does not see the variables of this command line.
SYN_TOP_PARAMS = $(shell echo 'hl_print: ; @echo $$(VERILOG_TOP_PARAMS)' | MAKEFLAGS= \
                 $(MAKE) --no-print-directory -s -f $(1) -f - hl_print $(2) \
                 $(if $(HL_EXTRA_PARAMS),HL_EXTRA_PARAMS="$(HL_EXTRA_PARAMS)"))

.PHONY: synth-blocks synth-join synth-join-buffered synth-model $(addprefix synth-block-,$(SYN_BLOCKS))

synth:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_LOG).log
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-blocks
	$(MAKE) --no-print-directory synth-join

SYN_LEFT_OUT = $(filter-out $(SYN_JOIN_UNITS),$(SYN_BLOCKS))
SYN_JOINED = SYNTH_NETLIST_FILES="$(SYN_TOP) $(foreach b,$(SYN_BLOCKS),$(call SYN_NETLIST,$(b)))"

synth-join:
	$(SYN_FLOW) DESIGN_NAME=hl_mimo DESIGN_NICKNAME=hl_mimo_top \
	  SYNTH_BLACKBOXES="$(SYN_BLOCKS)" results/asap7/hl_mimo_top/$(SYN_SIZE)/1_2_yosys.v \
	  >> $(SYN_LOG).log 2>&1
	python3 syn/strip_params.py $(call SYN_NETLIST,hl_mimo_top) $(SYN_TOP) $(SYN_BLOCKS) \
	  --params "$(call SYN_TOP_PARAMS,$(SYN_CONFIG),$(SYN_PARAMS_$(SYN_SIZE)))" \
	  --log $(SYN_DIR)/logs/asap7/hl_mimo_top/$(SYN_SIZE)/1_1_yosys_canonicalize.log
	$(SYN_FLOW) DESIGN_NAME=hl_mimo DESIGN_NICKNAME=hl_mimo_top $(SYN_JOIN) HL_JOIN=models \
	  >> $(SYN_LOG).log 2>&1
ifneq ($(SYN_WHOLE_$(SYN_SIZE)),)
	$(if $(SYN_LEFT_OUT),,$(SYN_FLOW) DESIGN_NAME=hl_mimo SYNTH_HIERARCHICAL=1 $(SYN_JOINED) \
	  results/asap7/hl_mimo/$(SYN_SIZE)/1_2_yosys.v >> $(SYN_LOG).log 2>&1)
	$(SYN_FLOW) DESIGN_NAME=hl_mimo SYNTH_HIERARCHICAL=1 $(SYN_JOINED) synth >> $(SYN_LOG).log 2>&1
	$(SYN_FLOW) DESIGN_NAME=hl_mimo SYNTH_HIERARCHICAL=1 $(SYN_STA) \
	  HL_STAGE=synth >> $(SYN_LOG).log 2>&1
endif
	$(call SYN_JOIN_REPORT,hl_mimo_top) > $(SYN_LOG).txt; rc=$$?; \
	  $(if $(SYN_WHOLE_$(SYN_SIZE)),$(SYN_REPORT) full hl_mimo $(SYN_SIZE) >> $(SYN_LOG).txt || rc=1;) \
	  cat $(SYN_LOG).txt; exit $$rc

synth-model:
	ulimit -v $$(($(SYN_JOIN_GB) * 1048576)) && \
	  $(SYN_FLOW) DESIGN_NAME=$(UNIT) run RUN_SCRIPT=$(CURDIR)/syn/sta_model.tcl \
	  RUN_LOG_NAME_STEM=hl_sta_unbuffered OPENROAD_EXE=$(or $(shell command -v sta),sta) \
	  > $(SYN_LOG)_$(UNIT)_unbuffered.log 2>&1

synth-join-buffered:
	ulimit -v $$(($(SYN_JOIN_GB) * 1048576)) && \
	  $(SYN_FLOW) DESIGN_NAME=hl_mimo DESIGN_NICKNAME=hl_mimo_buffered $(SYN_JOIN) HL_JOIN=netlists \
	  > $(SYN_LOG)_buffered.log 2>&1
	$(call SYN_JOIN_REPORT,hl_mimo_buffered) > $(SYN_LOG)_buffered.txt; \
	  rc=$$?; cat $(SYN_LOG)_buffered.txt; exit $$rc

synth-blocks: $(addprefix $(SYN_STAMP)/,$(SYN_BLOCKS))

$(addprefix synth-block-,$(SYN_BLOCKS)): synth-block-%: $(SYN_STAMP)/%

$(addprefix $(SYN_STAMP)/,$(SYN_BLOCKS)): $(SYN_STAMP)/%: $(SYN_SRC)
	@mkdir -p $(SYN_STAMP)
	@rm -f $@
	$(SYN_FLOW) DESIGN_NAME=$* SYNTH_HIERARCHICAL=1 \
	  results/asap7/$*/$(SYN_SIZE)/1_1_yosys_canonicalize.rtlil > $(SYN_LOG)_$*.log 2>&1
	python3 syn/dedup_rtlil.py \
	  $(SYN_DIR)/results/asap7/$*/$(SYN_SIZE)/1_1_yosys_canonicalize.rtlil >> $(SYN_LOG)_$*.log
	$(SYN_FLOW) DESIGN_NAME=$* SYNTH_HIERARCHICAL=1 \
	  results/asap7/$*/$(SYN_SIZE)/1_2_yosys.v >> $(SYN_LOG)_$*.log 2>&1
	$(SYN_FLOW) DESIGN_NAME=$* SYNTH_HIERARCHICAL=1 synth >> $(SYN_LOG)_$*.log 2>&1
	$(SYN_FLOW) DESIGN_NAME=$* SYNTH_HIERARCHICAL=1 $(SYN_STA) HL_STAGE=synth \
	  HL_TIMING_MODEL=1 >> $(SYN_LOG)_$*.log 2>&1
	@touch $@

# LAYOUT
# Every partition through the whole flow, or some: make pnr PARTS=hl_ctl
# A layout run takes PNR_CORES threads, fewer than synthesis, because it
# shares the machine with other runs. Each flow step is kept, so a stopped
# run goes on from its last finished step. make pnr-report prints one row per
# partition and per block from the reports of the last runs.
PNR_CORES ?= 2
PNR_ORFS = $(SYN_ORFS) NUM_CORES=$(PNR_CORES) FLOW_VARIANT=pnr $(SYN_PARAMS_reduced)
PNR_RESULTS = $(SYN_DIR)/results/asap7/$(1)/pnr

# The block list of a unit, as syn/config.mk gives it
PNR_BLOCKS_OF = $(shell echo 'hl_print: ; @echo $$(HL_BLOCKS_$(1))' | MAKEFLAGS= \
                $(MAKE) --no-print-directory -s -f $(SYN_CONFIG) -f - hl_print)
PNR_SPLIT = $(foreach p,$(1),$(p)$(if $(call PNR_BLOCKS_OF,$(p)),=$(subst $(eval) ,$(comma),$(call PNR_BLOCKS_OF,$(p)))))
comma := ,

.PHONY: pnr-report pnr-block

# The clock arrival at every register and macro clock pin of the routed
# layout, one corner at a time, for the interface clock check of the report
define PNR_CLOCK_FINAL
for corner in WC BC; do \
	  $(1) CORNERS=$$corner run RUN_SCRIPT=$(CURDIR)/syn/clock_arrival.tcl \
	    RUN_LOG_NAME_STEM=hl_clock_final_$$corner HL_CLOCK_STAGE=final || exit 1; \
	done
endef

# A partition that fails does not stop the others. The table of every
# partition ends the run and fails on any miss, and so does a run whose PARTS
# leaves out a unit.
pnr:
	@rc=0; for part in $(filter-out $(PARTS),$(SYN_BLOCKS)); do \
	  echo "pnr: $$part is not laid out in this run"; rc=1; \
	done; \
	for part in $(PARTS); do \
	  $(MAKE) --no-print-directory pnr-$$part || rc=1; \
	done; \
	$(SYN_REPORT) layout $(call PNR_SPLIT,$(PARTS)) || rc=1; \
	exit $$rc

# SYNTHESIS OF A HIERARCHICAL UNIT
# The unit is synthesized with its blocks as black boxes from the RTL, not as
# the liberty cells that the flow's BLOCKS gives synthesis, because yosys
# stops on the parameters that the SystemVerilog front end copies onto every
# block instance (a timing model has none). The block models still take part
# in the flow's dependencies, so the synthesis is removed when a model is
# newer, to be run again here rather than with BLOCKS in the layout call.
# The netlist names each block with the parameters of its instance, which the
# netlist reader of OpenROAD rejects, so syn/strip_params.py strips them. It
# first elaborates the blocks with slang at the -G settings of their own runs
# and stops when an instance has other parameter values or connects a net of
# another width to a block port, or when yosys resized a block port in the
# log of the first synthesis step. Link would only warn on a port of another
# width (STA-0200) and leave it unconnected, and yosys fits the connections
# of an instance to the ports of the black box it made from another one. The
# netlist is only rewritten when it changes, so that the later steps are not
# run again.
PNR_SYNTH = $(SYN_DIR)/results/asap7/$(1)/$(2)/1_1_yosys_canonicalize.rtlil
PNR_TYP_LIBS = $(foreach b,$(call PNR_BLOCKS_OF,$(1)),$(call PNR_RESULTS,$(1)_$(b))/$(b)_typ.lib)

# The flow reruns a partition when a Verilog source is newer than its
# synthesis, but it does not see the include files or the SDC
# $(call PNR_INCLUDES,<results folder>)
define PNR_INCLUDES
@for file in $(wildcard rtl/include/*.vh) syn/constraints.sdc; do \
	  if [ $$file -nt $(1)/1_1_yosys_canonicalize.rtlil ]; then rm -f $(1)/1_1_yosys_canonicalize.rtlil; fi; \
	done
endef

# $(call PNR_UNIT_SYNTH,<unit>,<variant>,<flow call>)
define PNR_UNIT_SYNTH
$(call PNR_INCLUDES,$(SYN_DIR)/results/asap7/$(1)/$(2))
	@for lib in $(call PNR_TYP_LIBS,$(1)); do \
	  if [ $$lib -nt $(call PNR_SYNTH,$(1),$(2)) ]; then rm -f $(call PNR_SYNTH,$(1),$(2)); fi; \
	done
	$(3) DESIGN_NAME=$(1) $(if $(call PNR_BLOCKS_OF,$(1)),BLOCKS= \
	  SYNTH_BLACKBOXES="$(call PNR_BLOCKS_OF,$(1))") results/asap7/$(1)/$(2)/1_2_yosys.v
	$(if $(call PNR_BLOCKS_OF,$(1)),python3 syn/strip_params.py $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v \
	  $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v.strip $(call PNR_BLOCKS_OF,$(1)) \
	  --params "$(call SYN_TOP_PARAMS,$(CURDIR)/syn/block.mk,$(SYN_PARAMS_reduced))" \
	  --log $(SYN_DIR)/logs/asap7/$(1)/$(2)/1_1_yosys_canonicalize.log && \
	  { cmp -s $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v.strip $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v && \
	    rm $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v.strip || \
	    mv $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v.strip $(SYN_DIR)/results/asap7/$(1)/$(2)/1_2_yosys.v; })
endef

# make pnr-synth PNR_UNIT=<unit> runs this synthesis and check alone, without
# the block layouts
.PHONY: pnr-synth

pnr-synth:
	@test -n "$(PNR_UNIT)" || { echo "pnr-synth: PNR_UNIT is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)
	$(call PNR_UNIT_SYNTH,$(PNR_UNIT),pnr,$(PNR_ORFS))

$(addprefix pnr-,$(PARTS)): pnr-%:
	@mkdir -p $(SYN_DIR)
	@for block in $(call PNR_BLOCKS_OF,$*); do \
	  $(MAKE) --no-print-directory pnr-block PNR_UNIT=$* PNR_BLOCK=$$block || exit 1; \
	done
	$(call PNR_UNIT_SYNTH,$*,pnr,$(PNR_ORFS))
	$(PNR_ORFS) DESIGN_NAME=$* finish
	$(PNR_ORFS) DESIGN_NAME=$* $(SYN_STA) HL_STAGE=final
	$(call PNR_CLOCK_FINAL,$(PNR_ORFS) DESIGN_NAME=$*)
	$(SYN_REPORT) layout $(call PNR_SPLIT,$*)

# BLOCK OF A HIERARCHICAL UNIT
# Laid out from syn/block.mk under <unit>_<block>, then its abstract: the LEF
# and a timing model per corner, <block>_WC.lib and <block>_BC.lib.
# Each model is written by a run that loads its own corner only. With both
# corners loaded, the BC model of hl_llr_bias took its clock-to-output arcs
# from the WC clock tree (362 ps instead of 213 ps on cm_o[0] after CTS),
# which hides hold violations of the unit at BC. The library inside each
# model is renamed to <block>_<corner>, because the flow names both after the
# block and STA warns when the unit reads them (STA-1140).
# The flow's BLOCKS rules also name a <block>_typ.lib, which is a copy of the
# WC model (syn/config.mk).
PNR_BLOCK_DIR = $(call PNR_RESULTS,$(PNR_UNIT)_$(PNR_BLOCK))
PNR_BLOCK_LOGS = $(SYN_DIR)/logs/asap7/$(PNR_UNIT)_$(PNR_BLOCK)/pnr
PNR_BLOCK_ORFS = $(PNR_ORFS) DESIGN_CONFIG=$(CURDIR)/syn/block.mk DESIGN_NAME=$(PNR_BLOCK) \
                 DESIGN_NICKNAME=$(PNR_UNIT)_$(PNR_BLOCK)
PNR_BLOCK_CORNERS = WC BC

pnr-block:
	@mkdir -p $(SYN_DIR)
	$(call PNR_INCLUDES,$(PNR_BLOCK_DIR))
	$(PNR_BLOCK_ORFS) finish
	@for corner in $(PNR_BLOCK_CORNERS); do \
	  lib=$(PNR_BLOCK_DIR)/$(PNR_BLOCK)_$$corner.lib; \
	  if [ $$lib -nt $(PNR_BLOCK_DIR)/6_final.odb ] && \
	     head -1 $$lib | grep -qx "library ($(PNR_BLOCK)_$$corner) {"; then \
	    continue; \
	  fi; \
	  echo $(PNR_BLOCK_ORFS) CORNERS=$$corner do-generate_abstract; \
	  $(PNR_BLOCK_ORFS) CORNERS=$$corner do-generate_abstract || exit 1; \
	  sed -i "1s/^library (.*) {$$/library ($(PNR_BLOCK)_$$corner) {/" $$lib || exit 1; \
	  head -1 $$lib | grep -qx "library ($(PNR_BLOCK)_$$corner) {" || exit 1; \
	  mv $(PNR_BLOCK_LOGS)/generate_abstract.log $(PNR_BLOCK_LOGS)/generate_abstract_$$corner.log || exit 1; \
	  mv $(PNR_BLOCK_LOGS)/generate_abstract.json $(PNR_BLOCK_LOGS)/generate_abstract_$$corner.json || exit 1; \
	done
	cp -p $(PNR_BLOCK_DIR)/$(PNR_BLOCK)_WC.lib $(PNR_BLOCK_DIR)/$(PNR_BLOCK)_typ.lib
	@if [ ! $(PNR_BLOCK_LOGS)/hl_sta.log -nt $(PNR_BLOCK_DIR)/6_final.odb ] || \
	   ! grep -qx "HL done" $(PNR_BLOCK_LOGS)/hl_sta.log; then \
	  echo $(PNR_BLOCK_ORFS) $(SYN_STA) HL_STAGE=final; \
	  $(PNR_BLOCK_ORFS) $(SYN_STA) HL_STAGE=final || exit 1; \
	fi
	$(call PNR_CLOCK_FINAL,$(PNR_BLOCK_ORFS))

# INTERFACE CLOCK MEASUREMENT
# make pnr-clock PNR_UNIT=<unit> [PNR_BLOCK=<block>] takes a partition through
# clock tree synthesis without timing repair (FLOW_VARIANT clock), against the
# ideal interface clock of the SDC, reads the clock arrival at every register
# and macro clock pin, one corner at a time, and prints the HL_CLOCK figures
# of syn/config.mk. A unit with blocks is measured with the abstracts of its
# block layouts (make pnr-block, FLOW_VARIANT pnr), which must exist: the
# flow looks for them under the variant of the unit, so the clock variant of
# each block is a link to its pnr variant. The unit is synthesized with its
# blocks as black boxes, as in its layout run.
PNR_CLOCK_NAME = $(or $(PNR_BLOCK),$(PNR_UNIT))
PNR_CLOCK_NICK = $(if $(PNR_BLOCK),$(PNR_UNIT)_$(PNR_BLOCK),$(PNR_UNIT))
PNR_CLOCK_FLOW = $(SYN_ORFS) NUM_CORES=$(PNR_CORES) FLOW_VARIANT=clock $(SYN_PARAMS_reduced) \
                 $(if $(PNR_BLOCK),DESIGN_CONFIG=$(CURDIR)/syn/block.mk) \
                 SKIP_CTS_REPAIR_TIMING=1
PNR_CLOCK_ORFS = $(PNR_CLOCK_FLOW) DESIGN_NAME=$(PNR_CLOCK_NAME) DESIGN_NICKNAME=$(PNR_CLOCK_NICK)
PNR_CLOCK_BLOCKS = $(if $(PNR_BLOCK),,$(call PNR_BLOCKS_OF,$(PNR_UNIT)))

.PHONY: pnr-clock

pnr-clock:
	@test -n "$(PNR_UNIT)" || { echo "pnr-clock: PNR_UNIT is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@for block in $(PNR_CLOCK_BLOCKS); do \
	  dir=$(SYN_DIR)/results/asap7/$(PNR_UNIT)_$$block; \
	  for f in $$block.lef $${block}_WC.lib $${block}_BC.lib $${block}_typ.lib; do \
	    test -f $$dir/pnr/$$f || { echo "pnr-clock: $$dir/pnr/$$f is missing, run make pnr-block"; exit 1; }; \
	  done; \
	  for kind in results logs; do \
	    link=$(SYN_DIR)/$$kind/asap7/$(PNR_UNIT)_$$block/clock; \
	    test -L $$link || { test ! -e $$link && ln -s pnr $$link; } || \
	      { echo "pnr-clock: $$link is not a link to pnr"; exit 1; }; \
	  done; \
	done
	$(if $(PNR_CLOCK_BLOCKS),$(call PNR_UNIT_SYNTH,$(PNR_UNIT),clock,$(PNR_CLOCK_FLOW)))
	$(PNR_CLOCK_ORFS) cts
	@for corner in WC BC; do \
	  echo $(PNR_CLOCK_ORFS) CORNERS=$$corner run HL_CLOCK_STAGE=cts; \
	  $(PNR_CLOCK_ORFS) CORNERS=$$corner run RUN_SCRIPT=$(CURDIR)/syn/clock_arrival.tcl \
	    RUN_LOG_NAME_STEM=hl_clock_$$corner HL_CLOCK_STAGE=cts || exit 1; \
	done
	$(SYN_REPORT) clock $(PNR_CLOCK_NAME) $(SYN_DIR)/results/asap7/$(PNR_CLOCK_NICK)/clock

# POWER GRID OF A PARTITION
# make pnr-pdn PNR_UNIT=<unit> [PNR_BLOCK=<block>] builds the floorplan and
# power grid of a block or a flat unit in the clock variant and checks that
# the grid reaches every macro and tap cell (syn/pdn_check.tcl). A unit with
# blocks gets its grid checked in the final report of its layout run.
.PHONY: pnr-pdn

pnr-pdn:
	@mkdir -p $(SYN_DIR)
	$(PNR_CLOCK_ORFS) floorplan
	$(PNR_CLOCK_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pdn_check.tcl RUN_LOG_NAME_STEM=hl_pdn

pnr-report:
	$(SYN_REPORT) layout $(call PNR_SPLIT,$(PARTS))
