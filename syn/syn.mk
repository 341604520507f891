# Synthesis and layout with the OpenROAD flow, run on a copy of the tree

FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD ?= $(abspath $(BUILD))/synth
SYN_TREE := $(SYN_BUILD)/tree
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_TREE)/syn/config.mk

# Full-size synthesis
SYN_FULL := $(SYN_BUILD)/full
SYN_FULL_RESULTS := $(SYN_FULL)/results/asap7/fmg_ofdmrx/base
SYN_FULL_REPORTS := $(SYN_FULL)/reports/asap7/fmg_ofdmrx/base

# Layout build of one unit at reduced size, see the README. The flow takes
# the parameters as a Tcl list of names and values.
PNR_TOP ?= fmg_correlator
PNR_PARAMS ?= NUM_STREAMS 8
PNR_VARIANT ?= pnr_corr_s8
SYN_PNR := $(SYN_BUILD)/$(PNR_VARIANT)

.PHONY: synth pnr syn-tree

syn-tree:
	@mkdir -p $(SYN_TREE)
	@rsync -a --delete rtl syn $(SYN_TREE)/

synth: syn-tree
	@mkdir -p $(SYN_FULL)
	@echo "synth: full design, log in $(SYN_FULL)/flow.log"
	@cd $(SYN_FULL) && TMPDIR=/tmp $(SYN_FLOW) WORK_HOME=$(SYN_FULL) synth \
	  > $(SYN_FULL)/flow.log 2>&1 || { tail -n 30 $(SYN_FULL)/flow.log; exit 1; }
	@cd $(SYN_FULL) && \
	  FMG_LIBS="$$($(SYN_FLOW) WORK_HOME=$(SYN_FULL) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  FMG_NETLIST=$(SYN_FULL_RESULTS)/1_2_yosys.v FMG_TOP=fmg_ofdmrx \
	  FMG_SDC=$(SYN_TREE)/syn/constraint.sdc FMG_REPORT_DIR=$(SYN_FULL) \
	  sta -no_splash -exit $(SYN_TREE)/syn/synth_timing.tcl > $(SYN_FULL)/sta.log 2>&1 || \
	  { tail -n 30 $(SYN_FULL)/sta.log; exit 1; }
	@grep -E 'cells$$|Chip area' $(SYN_FULL_REPORTS)/synth_stat.txt | tail -n 2
	@cat $(SYN_FULL)/timing_summary.txt
	@echo "worst paths: $(SYN_FULL)/worst_paths.rpt"

pnr: syn-tree
	@mkdir -p $(SYN_PNR)
	@echo "pnr: $(PNR_TOP) $(PNR_PARAMS), log in $(SYN_PNR)/flow.log"
	@cd $(SYN_PNR) && TMPDIR=/tmp $(SYN_FLOW) WORK_HOME=$(SYN_PNR) \
	  FLOW_VARIANT=$(PNR_VARIANT) DESIGN_NAME=$(PNR_TOP) \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" finish \
	  > $(SYN_PNR)/flow.log 2>&1 || { tail -n 30 $(SYN_PNR)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-check

# Sign-off figures of a finished layout, also of a run made elsewhere
# (make pnr-check SYN_PNR=path/to/run)
PNR_REPORTS = $(SYN_PNR)/reports/asap7/fmg_ofdmrx/$(PNR_VARIANT)
PNR_LOGS = $(SYN_PNR)/logs/asap7/fmg_ofdmrx/$(PNR_VARIANT)

.PHONY: pnr-check
pnr-check:
	@syn/check_layout.py $(PNR_REPORTS) $(PNR_LOGS)
