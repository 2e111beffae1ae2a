# Tornio-CE build flow
#
# Conventions
# - A unit test lives in dv/unit/<name>/ with a file list tb.f (paths relative
#   to the repository root, either -f rtl/tce_default.f or the rtl files it
#   needs, then its testbench files) and a top module tb_<name>.
# - An optional runs.txt in that folder lists one run per line as
#   "<run name> <plusargs...>". Without it there is one run named <name>.
# - Top-level tests live in dv/top/ under the same rules (tb.f, tb_top, runs.txt).
# - A run passes when it exits 0 and prints a line starting with PASS, and
#   fails otherwise (no PASS line, a FAIL line, a crash or a time-out).
# - dv/known_failures.txt lists run names, one a line with the reason after a
#   "#". Those runs still run and are reported as known failures, and do not
#   fail the regression. A listed run that passes counts as passed.
# - Verilator builds go to build/<test name>/ with -Wall and the waivers in
#   rtl/tce_lint.vlt, and every waiver there carries its reason. Runs start
#   from random state (+verilator+rand+reset+2) with a fixed seed per run.
# - Never compile with -march=native.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

PYTHON ?= python3
BUILDS := default reduced layout
TOP := tce_top
MACROS := $(sort $(wildcard rtl/macros/*.sv))
SV_SOURCES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

VERILATOR_LINT := verilator --lint-only -Wall rtl/tce_lint.vlt
SLANG_LINT := slang -Werror --error-limit=50

.PHONY: mse-full mse-grid adaptive-grid adaptive-table meas-accuracy dft-noise-full help check-files lint $(addprefix lint-,$(BUILDS)) lint-format test elab \
	mutants mutants-ci mutants-draw mutants-equiv formal coverage coverage-all

help:
	@echo "make lint | test [RUNS=<run names>] | elab | mutants | mutants-draw N=<count> [UNIT=<unit>] [RUN=<run>] | synth | pnr"
	@echo "make formal | coverage | coverage-all"

# Fail early and by name when a design file is missing
check-files:
	@missing=$$(grep -hE '^rtl/.*\.sv$$' rtl/tce_common.f | while read -r file; do \
	  [ -f "$$file" ] || echo "  $$file"; done); \
	if [ -n "$$missing" ]; then \
	  echo "Design files listed in rtl/tce_common.f are missing:"; echo "$$missing"; exit 1; fi

lint: $(addprefix lint-,$(BUILDS)) lint-format

# Units that tce_top does not instantiate yet are linted and elaborated as
# tops of their own, so that no file of the file lists goes unchecked.
UNWIRED_TOPS :=

$(addprefix lint-,$(BUILDS)): lint-%: check-files
	@for top in $(TOP) $(UNWIRED_TOPS); do \
	  echo "lint $*: verilator, top $$top"; \
	  $(VERILATOR_LINT) -f rtl/tce_$*.f --top-module $$top || exit 1; \
	  echo "lint $*: slang, top $$top"; \
	  $(SLANG_LINT) -f rtl/tce_$*.f --top $$top || exit 1; \
	done
	@echo "lint $*: clean"

lint-format:
	@echo "lint format: verible-verilog-format --verify on $(words $(SV_SOURCES)) files"
	@bad=0; for file in $(SV_SOURCES); do \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "  needs formatting: $$file"; bad=1; }; \
	done; exit $$bad

test:
	$(PYTHON) scripts/regress.py $(RUNS)

# Undriven and multiply driven bits and loops across modules come from
# Verilator on the flattened synthesis view. Latches, loops inside a module
# and conflicting drivers come from Yosys on the hierarchy.
elab: check-files
	@mkdir -p build/elab
	@for top in $(TOP) $(UNWIRED_TOPS); do \
	  echo "elab: driver check of the synthesis view, top $$top"; \
	  verilator --lint-only -DSYNTHESIS -Wno-lint -Wno-style -Wwarn-UNDRIVEN -Werror-UNDRIVEN \
	    -Wwarn-UNOPTFLAT -Werror-UNOPTFLAT \
	    -Werror-MULTIDRIVEN -f rtl/tce_default.f $(MACROS) --top-module $$top || exit 1; \
	  echo "elab: yosys, top $$top"; \
	  ELAB_TOP=$$top TMPDIR=/tmp yosys -q -l build/elab/yosys_$$top.log -c syn/elab.tcl \
	    || exit 1; \
	done

# Full-count MSE proof: 20,480 realizations a comb factor, outside CI
mse-full:
	$(PYTHON) scripts/regress.py mse_d2
	@for run in "mse_d2 7" "mse_d4 8" "mse_d8 9"; do set -- $$run; \
	  echo "mse-full: $$1 with 20,480 realizations"; \
	  build/top/obj/Vtb_top +verilator+rand+reset+2 +test=$$1 +seed=$$2 +realizations=20480 \
	    > build/top/$$1_full.log 2>&1; \
	  grep -E "^(PASS|FAIL)|$$1:" build/top/$$1_full.log; \
	  grep -q "^PASS" build/top/$$1_full.log || exit 1; done

# Estimate MSE on faded channels against the double-precision model, every
# case, SNR point and estimator of the build, outside CI, for three users of one
# port and a fourth with a group of GRID_GROUP_PORTS ports. The channels are drawn
# afresh with seeds other than those of dv/tests/cases.
GRID_CASES := ped_a_3 ped_a_120 veh_b_120 sui_5
GRID_POLICIES ?= linear averaging dft lmmse adaptive
GRID_SLOTS ?= 4
GRID_REALIZATIONS ?= 48
GRID_GROUP_PORTS ?= 4
mse-grid:
	$(PYTHON) scripts/regress.py faded_ped_a_3
	@mkdir -p build/mse_grid && rm -f build/mse_grid/results.tsv
	$(PYTHON) dv/model/make_cases.py --out build/mse_grid --realizations $(GRID_REALIZATIONS) --seed 1000
	@status=0; for policy in $(GRID_POLICIES); do for case in $(GRID_CASES); do \
	  log=build/mse_grid/$${case}_$$policy.log; \
	  echo "mse-grid: $$case, $$policy, $(GRID_SLOTS) slots a point"; \
	  build/top/obj/Vtb_top +verilator+rand+reset+2 +test=faded +seed=101 \
	    +channel=build/mse_grid/faded_$$case.txt +dump=build/mse_grid/$${case}_$$policy.dump \
	    +results=build/mse_grid/results.tsv +policy=$$policy +slots_per_snr=$(GRID_SLOTS) \
	    +group_ports=$(GRID_GROUP_PORTS) \
	    > $$log 2>&1 || status=1; \
	  sed -n '/SNR dB/,/check_faded/p' $$log; \
	  grep -q "^FAIL" $$log && status=1; grep -q "^PASS" $$log || status=1; \
	done; done; \
	$(PYTHON) dv/model/grid_summary.py build/mse_grid/results.tsv || status=1; \
	echo "mse-grid: results in build/mse_grid/results.tsv"; exit $$status

# Adaptive choice by predicted MSE against the better fixed estimator in double
# precision, outside CI, with the reset values of dv/tests/cases/est_rule.txt on
# seeds other than the one they were derived on. adaptive-table derives them
# again and rewrites that file.
ADAPTIVE_REALIZATIONS ?= 18
adaptive-grid:
	@mkdir -p build/adaptive_grid
	$(PYTHON) dv/model/check_adaptive.py --realizations $(ADAPTIVE_REALIZATIONS) --seed 2 5 6 \
	  --cache build/adaptive_grid | tee build/adaptive_grid/check_adaptive.log

adaptive-table:
	@mkdir -p build/adaptive_grid
	$(PYTHON) dv/model/check_adaptive.py --realizations $(ADAPTIVE_REALIZATIONS) --derive-seed 1 \
	  --method noiseless --write-table --seed 2 --cache build/adaptive_grid | tee build/adaptive_grid/adaptive_table.log

# Range and accuracy of the SNR and delay spread measurement in double
# precision, outside CI
meas-accuracy:
	@mkdir -p build/meas_accuracy
	cd dv/model && $(PYTHON) meas_accuracy.py --realizations 40 | tee ../../build/meas_accuracy/meas_accuracy.log

# DFT smoothing noise term over 20,480 flat-channel realizations, outside CI,
# in eight parts of their own seeds (DFT_NOISE_JOBS of them at once)
DFT_NOISE_JOBS ?= 4
dft-noise-full:
	$(PYTHON) scripts/regress.py dft_noise
	$(PYTHON) scripts/dft_noise_full.py --jobs $(DFT_NOISE_JOBS)

mutants:
	$(PYTHON) scripts/mutants.py run $(if $(ONLY),--only $(ONLY))

# CI runs this right after make test, whose passing runs serve as the baseline
mutants-ci:
	$(PYTHON) scripts/mutants.py run --reuse-baseline

mutants-draw:
	$(PYTHON) scripts/mutants.py draw $(N) $(if $(UNIT),--unit $(UNIT)) $(if $(RUN),--run $(RUN))

# Equivalence proofs of surviving mutants
mutants-equiv:
	$(PYTHON) scripts/mutants.py equiv

# Each formal task is <sby file>:<task>, listed longest first and run
# FORMAL_JOBS at a time. A task that fails, errs or times out fails the target.
FORMAL_TASKS := ingress:writes ingress:events job:cover finterp:cover job:bmc \
	ingress:cover finterp:prove
FORMAL_JOBS ?= 2
FORMAL_RESULTS := $(addprefix build/formal/,$(addsuffix .result,$(subst :,-,$(FORMAL_TASKS))))

formal:
	@mkdir -p build/formal && rm -f $(FORMAL_RESULTS)
	@start=$$SECONDS; \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(FORMAL_RESULTS); \
	passed=0; failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal run time $$((SECONDS - start)) s"; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Run one task and keep its outcome, so that the other tasks still run. Each
# task gets a prefix of its own, because sby -f removes the status database
# that the tasks of one file would otherwise share while another task uses it.
build/formal/%.result:
	@name=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); log=build/formal/$*.log; \
	echo "formal: $$name $$task"; \
	if (cd formal && sby -f --prefix ../build/formal/$* $$name.sby $$task) > $$log 2>&1; then \
	  echo pass > $@; echo "PASS formal_$${name}_$$task"; \
	else \
	  echo fail > $@; echo "FAIL formal_$${name}_$$task (see $$log)"; \
	fi; \
	grep -h "summary: Elapsed clock time" $$log | tail -n 1

# Line and branch coverage of rtl/ over every top-level run and the unit
# tests that reach lines the top level cannot (UNIT_TESTS of scripts/coverage.py).
# coverage-all adds every other unit test, to check that choice.
COVERAGE_JOBS ?= 6
coverage:
	$(PYTHON) scripts/coverage.py --build build/coverage --parallel $(COVERAGE_JOBS)

coverage-all:
	$(PYTHON) scripts/coverage.py --build build/coverage --parallel $(COVERAGE_JOBS) --all

# Synthesis and layout targets (synth, pnr)
include syn/syn.mk
