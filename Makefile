# Changhua-DSP receiver

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
PYTHON ?= python3
BUILD := build
LINT_SIZES := 16 128
TOP_LIST := rtl/chd_top.f
LINT_WAIVERS := rtl/chd_lint.vlt
MACRO_MODELS := dv/macros/macros.f
TESTS ?=
UNITS := fe cdc tr mimo foe cpr fsync llr mon ctl
SYNTH_SIZES ?= 16
SYNTH_HIERARCHY ?= flat

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang lint-header test test-sizes test-long size-twins test-seconds elab mutants mutants-ci \
	mutants-draw coverage coverage-all coverage-select formal synth gate gate-top pnr perf centre-sweep scan-sweep snr-split \
	compare clean

all: lint test elab

lint: lint-verilator lint-slang lint-header

# Lint every shipped build: the whole top at the layout size, and each unit at
# the product size, where a whole-top run needs more memory than the machine has.
# chd_mimo at P = 128 needs more memory under Verilator than the machine has
# (3.2 GB at P = 16, with eight times the slices at P = 128), so Verilator lints
# it at P = 16 and slang alone at P = 128. The runs share one pool, the longest
# first.
LINT_JOBS ?= 4
LINT_ORDER := cdc top mimo cpr fsync foe fe llr tr ctl mon
VERILATOR_LINT = verilator --lint-only -Wall -fno-dfg $(LINT_WAIVERS) -F $(MACRO_MODELS)

lint-verilator:
	@echo "lint: Verilator, chd_top and chd_mimo at SymbolsPerBeat=16, each other unit at SymbolsPerBeat=128"
	@echo top $(filter $(UNITS),$(LINT_ORDER)) $(filter-out $(LINT_ORDER),$(UNITS)) | tr ' ' '\n' | \
	  xargs -P $(LINT_JOBS) -I{} sh -c 'start=$$(date +%s); \
	  if [ {} = top ]; then \
	    $(VERILATOR_LINT) --top-module chd_top -GSymbolsPerBeat=16 -F $(TOP_LIST); \
	  elif [ {} = mimo ]; then \
	    $(VERILATOR_LINT) --top-module chd_mimo -GSymbolsPerBeat=16 -F rtl/chd_common.f -F rtl/chd_mimo.f; \
	  else \
	    $(VERILATOR_LINT) --top-module chd_{} -GSymbolsPerBeat=128 -F rtl/chd_common.f -F rtl/chd_{}.f; \
	  fi && echo "lint: chd_{} clean in $$(( $$(date +%s) - start )) s"'

lint-slang:
	@echo "lint: slang, SymbolsPerBeat=$(LINT_SIZES)"
	@echo $(LINT_SIZES) | tr ' ' '\n' | xargs -P 2 -I{} sh -c \
	  'slang --quiet -Werror --top chd_top -G SymbolsPerBeat={} -F $(MACRO_MODELS) -F $(TOP_LIST) \
	  && echo "lint: slang clean at SymbolsPerBeat={}"'
	@slang --quiet -Werror --top chd_mimo -G SymbolsPerBeat=128 -F $(MACRO_MODELS) \
	  -F rtl/chd_common.f -F rtl/chd_mimo.f && echo "lint: slang clean on chd_mimo at SymbolsPerBeat=128"

lint-header:
	@echo "lint: register header against doc/interface.rst"
	@$(PYTHON) sw/gen_regs_header.py --check

# Tests at a time, by default one for each core this run may use. make test leaves the tests
# of dv/size_twins.txt and dv/long_tests.txt to make test-sizes and make test-long unless
# tests are named. A passing test keeps its log and results only, and TEST_KEEP=1 keeps
# its data as well
TEST_JOBS ?=
TEST_KEEP ?=
TEST_RUN = $(PYTHON) dv/run_tests.py $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) $(if $(TEST_KEEP),--keep)

test:
	@$(TEST_RUN) --build $(BUILD)/tests \
	  $(if $(TESTS),--only $(TESTS),--leave size_twins.txt long_tests.txt)

# Check that each test still takes the arms of its twin at P = 16, then run them
test-sizes:
	@$(PYTHON) dv/size_twins.py --check
	@$(TEST_RUN) --build $(BUILD)/sizes --from size_twins.txt

# Check that each long test has its twin in make test and a known issue, then run them
test-long:
	@$(PYTHON) dv/long_tests.py
	@$(TEST_RUN) --build $(BUILD)/long --from long_tests.txt

# Write dv/size_twins.txt again from the elaboration at both sizes
size-twins:
	@$(PYTHON) dv/size_twins.py

# Write dv/test_seconds.txt again from the output of a whole make test run
test-seconds:
	@$(PYTHON) dv/test_seconds.py $(LOG)

# Elaborate for synthesis at both sizes
elab:
	@for size in $(LINT_SIZES); do \
	  echo "elab: SymbolsPerBeat=$$size"; \
	  $(ELAB_CHECK)$$size; \
	done

# Centre search of the reference model over 40 seeds at each size and offset
SWEEP_SIZES ?= 16 32 128

centre-sweep:
	@for size in $(SWEEP_SIZES); do \
	  (cd dv/unit/cdc_search && $(PYTHON) search_sweep.py --symbols-per-beat $$size) | grep -v "^gen:"; \
	done

# Centre search and CD scan of the reference model on use case 3's cold links, with
# the sequencer's grid and the earlier one
SCAN_SIZE ?= 128
SCAN_SEEDS ?= 10

scan-sweep:
	@$(PYTHON) dv/perf/scan_sweep.py --symbols-per-beat $(SCAN_SIZE) --seeds $(SCAN_SEEDS)

# Split of the pilot SNR gap on use case 7's channel in the reference model at P = 16
snr-split:
	@$(PYTHON) dv/perf/snr_split.py --cd-ps-nm 100 --acquisition 20 --length 6 --jobs 2 \
	  --out $(BUILD)/snr_split.json

# Deliberate test bugs, each applied to a copy of the tree
mutants-draw:
	@$(PYTHON) dv/mutants/draw.py --unit $(UNIT) --test $(TEST)

MUTANT_JOBS ?=

mutants-ci:
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --ci $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# Synthesize and time each unit at the slow corner
synth:
	@rm -f $(BUILD)/synth/summary.txt
	@mkdir -p $(BUILD)/synth
	@for size in $(SYNTH_SIZES); do \
	  for unit in $(UNITS); do \
	    $(SYNTH_UNIT) chd_$$unit $$size $(BUILD)/synth $(SYNTH_HIERARCHY) | tee -a $(BUILD)/synth/summary.txt; \
	  done; \
	done

# Reset each unit's synthesized netlist from X in the simulator, on the
# netlists of an earlier make synth at the same size and hierarchy
GATE_SIZE ?= 16

gate:
	@mkdir -p $(BUILD)/gate
	@passed=0; failed=0; \
	for unit in $(UNITS); do \
	  netlist=$(BUILD)/synth/chd_$${unit}_p$(GATE_SIZE)_$(SYNTH_HIERARCHY).v; \
	  log=$(BUILD)/gate/$${unit}_$(SYNTH_HIERARCHY).log; \
	  if [ ! -f "$$netlist" ]; then \
	    echo "gate: $$unit FAIL, no netlist $$netlist (run make synth first)"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  if $(GATE_SIM) dv/gate/tb_$${unit}_reset.sv "$$netlist" $(BUILD)/gate/$$unit >"$$log" 2>&1 \
	    && grep -q "^gate: PASS" "$$log"; then \
	    passed=$$((passed + 1)); result=pass; \
	  else \
	    failed=$$((failed + 1)); result=FAIL; \
	  fi; \
	  grep "^gate:" "$$log" | sed "s/^gate:/gate: $$unit/" || tail -5 "$$log"; \
	  echo "gate: $$unit $$result"; \
	done; \
	echo "gate: $$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]

# Top-level tests on chd_top built from the units' netlists of an earlier make
# synth, with the units of GATE_RTL_UNITS left as RTL
GATE_TOP_TESTS ?= top_regs
GATE_RTL_UNITS ?=
export GATE_RTL_UNITS

gate-top:
	@passed=0; failed=0; \
	for test in $(GATE_TOP_TESTS); do \
	  if $(GATE_TOP) dv/top/$$test $(BUILD)/synth $(GATE_SIZE) $(SYNTH_HIERARCHY) \
	    $(BUILD)/gate/$${test}_$(SYNTH_HIERARCHY)$(if $(GATE_RTL_UNITS),_mixed); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "gate-top: $$test FAIL"; \
	  fi; \
	done; \
	echo "gate-top: $$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]

# Prove the small-size properties, then run their twins in the simulator
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= 3

formal:
	@$(PYTHON) dv/formal/run_formal.py --build $(FORMAL_BUILD) --jobs $(FORMAL_JOBS)

# Line, branch and cover point coverage in Verilator, with one build per testbench
# and size. By default only the tests that dv/coverage/selected.txt picks run,
# held to the pick's own floors, and COVERAGE_ALL=1 or coverage-all runs them all
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_BUILDS ?= 2
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_JOBS ?= 3
COVERAGE_SIZES ?= 16
COVERAGE_OPTIONS ?=
COVERAGE_ALL ?=
COVERAGE_BUDGET ?= 4500
COVERAGE_SELECTION = $(if $(COVERAGE_ALL)$(TESTS),,--selection dv/coverage/selected.txt)
COVERAGE_RECORDED = dv/coverage/$(if $(COVERAGE_ALL)$(TESTS),recorded.txt,recorded_pick.txt)

coverage:
	@status=0; \
	$(PYTHON) dv/coverage/run_coverage.py --build $(COVERAGE_BUILD) --builds $(COVERAGE_BUILDS) \
	  --build-jobs $(COVERAGE_BUILD_JOBS) --jobs $(COVERAGE_JOBS) --sizes $(COVERAGE_SIZES) \
	  $(COVERAGE_SELECTION) $(COVERAGE_OPTIONS) $(if $(TESTS),--only $(TESTS)) || status=1; \
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) --sizes $(COVERAGE_SIZES) \
	  --recorded $(COVERAGE_RECORDED) $(COVERAGE_SELECTION) || status=1; \
	exit $$status

coverage-all:
	@$(MAKE) --no-print-directory coverage COVERAGE_ALL=1

# Pick the tests of make coverage again within the processor-time budget
coverage-select:
	@$(PYTHON) dv/coverage/select_tests.py --data $(COVERAGE_BUILD) --budget $(COVERAGE_BUDGET)

# Lay out each unit at P = 16, largest first, then check every result
PNR_SIZE := 16
PNR_ORDER := mimo cpr cdc fe fsync foe llr tr ctl mon
PNR_UNITS = $(filter $(UNITS),$(PNR_ORDER))

# Units over the cell limit of one layout run are laid out in parts: each
# block module below is laid out alone and placed as a macro in its unit
PNR_BLOCKS := fe=chd_fe_lane cpr=chd_cpr_bps_coarse,chd_cpr_bps_fine cdc=chd_fft,chd_cdc_bin_group mimo=chd_mimo_filter_group,chd_mimo_filter_update

pnr:
	@mkdir -p $(BUILD)/layout
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  blocks=$$(for entry in $(PNR_BLOCKS); do \
	    case $$entry in $$unit=*) echo "$${entry#*=}" | tr , ' ' ;; esac; done); \
	  $(PNR_UNIT) $$unit $(PNR_SIZE) $(BUILD)/layout $$blocks || status=1; \
	done; \
	$(PYTHON) syn/pnr_report.py --build $(BUILD)/layout $(PNR_UNITS) || status=1; \
	exit $$status

RUNS ?=
PERF_OPTIONS ?=

perf:
	@$(PYTHON) dv/perf/run_perf.py --build $(BUILD)/perf $(if $(RUNS),--runs $(RUNS)) $(PERF_OPTIONS)

# Block outputs of top-level tests on two RTL trees, NEW against REF
REF ?=
NEW ?= .
ALLOW_CHANGE ?=

compare:
	@if [ -z "$(REF)" ] || [ -z "$(TESTS)" ]; then \
	  echo "compare: give REF (a revision or a folder with rtl/) and TESTS"; exit 2; \
	fi
	@$(PYTHON) dv/compare/compare_trees.py --ref $(REF) --new $(NEW) --tests $(TESTS) \
	  --build $(BUILD)/compare $(if $(ALLOW_CHANGE),--allow-change)

clean:
	rm -rf $(BUILD)
