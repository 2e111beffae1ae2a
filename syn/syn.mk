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

# Gate-level reset check of a synthesized netlist in Icarus Verilog
GATE_TOP ?= tce_top
GATE_NETLIST ?= $(SYN_WORK)/synth/results/asap7/$(GATE_TOP)_default/base/1_2_yosys.v
GATE_WORK = build/gate/$(GATE_TOP)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_PACKAGES = $(filter %_pkg.sv,$(shell grep -E '^rtl/.*\.sv$$' rtl/tce_common.f))

.PHONY: gate gate-top

gate: syn-check-flow
	@test -f "$(GATE_NETLIST)" || { echo "gate: FAIL, no netlist at $(GATE_NETLIST)"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate: FAIL, no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(GATE_WORK)
ifeq ($(GATE_TOP),tce_top)
	@echo "gate: reading the AXI handshake bits from tce_pkg"
	verilator --binary -Wno-fatal --Mdir $(GATE_WORK)/fields --top-module tce_top_fields \
	  $(GATE_PACKAGES) dv/gate/tce_top_fields.sv > $(GATE_WORK)/fields.log 2>&1
	$(GATE_WORK)/fields/Vtce_top_fields > $(GATE_WORK)/fields.txt
endif
	$(PYTHON) dv/gate/gate_tb.py --netlist $(GATE_NETLIST) --top $(GATE_TOP) --work $(GATE_WORK) \
	  $(if $(filter tce_top,$(GATE_TOP)),--fields $(GATE_WORK)/fields.txt) \
	  --models $(GATE_CELLS) $(wildcard rtl/macros/*.sv)

# One top-level run with the netlist of GATE_TOP in place of its RTL
GATE_TEST ?= $(if $(filter tce_top,$(GATE_TOP)),top,top_layout)
GATE_RUN ?= $(if $(filter tce_top,$(GATE_TOP)),clean,layout_clean)

gate-top: syn-check-flow
	@test -f "$(GATE_NETLIST)" || { echo "gate-top: FAIL, no netlist at $(GATE_NETLIST)"; exit 1; }
	$(PYTHON) dv/gate/gate_top.py --unit $(GATE_TOP) --netlist $(GATE_NETLIST) \
	  --test $(GATE_TEST) --run $(GATE_RUN) --work build/gate/top_$(GATE_TOP)
