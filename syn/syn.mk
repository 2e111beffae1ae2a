# Synthesis and layout with the OpenROAD flow scripts

SYN_TOP ?= tce_top
PNR_TOP ?= tce_top
SYN_WORK ?= build/syn
SYN_CORES ?= 4
PNR_CORES ?= 2
PNR_SUMMARY = $(SYN_WORK)/pnr/$(PNR_TOP)_layout_summary.txt

SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk)

.PHONY: synth pnr syn-check-flow

syn-check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "syn: FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts"; exit 1; }

# Synthesize the default build and time it at the slow corner
synth: syn-check-flow
	@echo "synth: $(SYN_TOP), default build, yosys through the stock flow"
	set -o pipefail; $(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/synth) TCE_BUILD=default TCE_TOP=$(SYN_TOP) \
	  NUM_CORES=$(SYN_CORES) synth
	@echo "synth: OpenSTA at the slow corner"
	set -o pipefail; $(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/synth) TCE_BUILD=default TCE_TOP=$(SYN_TOP) \
	  RUN_SCRIPT=$(abspath syn/synth_report.tcl) RUN_LOG_NAME_STEM=1_3_synth_report run \
	  | grep '^synth:'

# Place and route the layout build to detailed route
pnr: syn-check-flow
	@echo "pnr: $(PNR_TOP), layout build, stock flow to detailed route on $(PNR_CORES) cores"
	set -o pipefail; $(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/pnr) TCE_BUILD=layout TCE_TOP=$(PNR_TOP) \
	  NUM_CORES=$(PNR_CORES) route
	@echo "pnr: extraction and OpenSTA at the slow and fast corners"
	set -o pipefail; $(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/pnr) TCE_BUILD=layout TCE_TOP=$(PNR_TOP) \
	  NUM_CORES=$(PNR_CORES) RUN_SCRIPT=$(abspath syn/pnr_report.tcl) \
	  RUN_LOG_NAME_STEM=5_4_pnr_report run | grep '^pnr:' | tee $(PNR_SUMMARY)
	@echo "pnr: checking routed nets, DRC count and the four slacks"
	awk -f syn/pnr_check.awk $(PNR_SUMMARY)

