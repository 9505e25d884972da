SYN_DIR    := build/synth
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_ORFS    = $(MAKE) --no-print-directory -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=3
SYN_STA     = run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=hl_sta
SYN_REPORT  = python3 syn/report.py --work $(SYN_DIR)

# LAYOUT PARTITIONS
# Laid out at BANK_TONES 256, one module per partition, under 50,000 cells.
# Cells after synthesis at WC:
#   hl_ctl 2,124   hl_out 976   hl_csi 18,567   hl_tbuf 6,495 (256 tones)
#   hl_rot 83,936, hl_llr 261,956 and hl_lin 104,433 are split into their
#   submodules; hl_qrd has no size parameters and is split into its pipeline
#   sections. The glue logic of a split unit is not in any partition.
PARTS ?= hl_ctl hl_out hl_csi hl_tbuf \
         hl_rot_admit hl_rot_cmul hl_llr_axis hl_llr_pack \
         hl_lin_bsub hl_lin_yt hl_lin_gain hl_lin_pair \
         hl_qrd_step0 hl_qrd_step1 hl_qrd_step2 hl_qrd_step3 \
         hl_qrd_post_solve hl_qrd_post_smat hl_qrd_post_snr

# hl_qrd_core instantiates each column step with its own parameters
$(foreach n,0 1 2 3,$(eval syn_top_hl_qrd_step$(n) = hl_qrd_step))
$(foreach n,0 1 2 3,$(eval syn_par_hl_qrd_step$(n) = STEP $(n) SIDE_W 21))
syn_top = $(or $(syn_top_$(1)),$(1))

.PHONY: synth synth-unit pnr $(addprefix pnr-,$(PARTS))

# UNIT
# One module alone at full size, synthesis and STA: make synth-unit UNIT=hl_llr
synth-unit:
	@mkdir -p $(SYN_DIR)
	$(SYN_ORFS) DESIGN_NAME=$(UNIT) FLOW_VARIANT=unit synth
	$(SYN_ORFS) DESIGN_NAME=$(UNIT) FLOW_VARIANT=unit $(SYN_STA) HL_STAGE=synth
	$(SYN_REPORT) synth $(UNIT) unit

# FULL DESIGN
# Runs for more than an hour: make synth > /dev/null 2>&1 &
# The summary goes to build/synth/hl_mimo_full.txt.
# A single yosys run of the whole design needs more memory than the machine
# has, so each block is synthesized alone, the top and the hl_qrd glue with
# the blocks as black boxes, and the netlists are joined for timing.
SYN_BLOCKS = hl_csi hl_qrd_core hl_qrd_post hl_tbuf hl_rot hl_lin hl_kbest hl_llr hl_out hl_ctl
SYN_NETLIST = $(CURDIR)/$(SYN_DIR)/results/asap7/$(1)/full/1_2_yosys.v
SYN_FULL_LOG = $(SYN_DIR)/hl_mimo_full.log

synth:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_FULL_LOG)
	$(foreach b,$(SYN_BLOCKS),$(SYN_ORFS) DESIGN_NAME=$(b) FLOW_VARIANT=full synth \
	  >> $(SYN_FULL_LOG) 2>&1 &&) true
	$(SYN_ORFS) DESIGN_NAME=hl_mimo DESIGN_NICKNAME=hl_mimo_top FLOW_VARIANT=full \
	  SYNTH_BLACKBOXES="$(SYN_BLOCKS)" synth >> $(SYN_FULL_LOG) 2>&1
	$(SYN_ORFS) DESIGN_NAME=hl_mimo FLOW_VARIANT=full SYNTH_HIERARCHICAL=1 \
	  SYNTH_NETLIST_FILES="$(call SYN_NETLIST,hl_mimo_top) $(foreach b,$(SYN_BLOCKS),$(call SYN_NETLIST,$(b)))" \
	  synth >> $(SYN_FULL_LOG) 2>&1
	$(SYN_ORFS) DESIGN_NAME=hl_mimo FLOW_VARIANT=full SYNTH_HIERARCHICAL=1 $(SYN_STA) \
	  HL_STAGE=synth >> $(SYN_FULL_LOG) 2>&1
	$(SYN_REPORT) full hl_mimo full hl_mimo_top $(SYN_BLOCKS) > $(SYN_DIR)/hl_mimo_full.txt; \
	  rc=$$?; cat $(SYN_DIR)/hl_mimo_full.txt; exit $$rc

# LAYOUT
# Every partition through the whole flow, or some: make pnr PARTS=hl_ctl
pnr: $(addprefix pnr-,$(PARTS))

$(addprefix pnr-,$(PARTS)): pnr-%:
	@mkdir -p $(SYN_DIR)
	$(SYN_ORFS) DESIGN_NAME=$(call syn_top,$*) DESIGN_NICKNAME=$* \
	  HL_EXTRA_PARAMS="$(syn_par_$*)" FLOW_VARIANT=pnr BANK_TONES=256 finish
	$(SYN_ORFS) DESIGN_NAME=$(call syn_top,$*) DESIGN_NICKNAME=$* \
	  HL_EXTRA_PARAMS="$(syn_par_$*)" FLOW_VARIANT=pnr BANK_TONES=256 \
	  $(SYN_STA) HL_STAGE=final
	$(SYN_REPORT) final $* pnr
