# Gavotte-CC lint, elaboration, tests and flows

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILDS := large small
BUILD_DIR ?= $(CURDIR)/build
SYNTH_DIR ?= /tmp/gv-build
SYNTH_BUILD ?= large
SYNTH_TOP ?= gv_top
SYNTH_PARAMS ?=
SEED ?= 1
JOBS ?= $(shell nproc)
ONLY ?=
MODEL_TIMEOUT ?= 300
FORMAL_TIMEOUT ?= 900
VENV ?= $(CURDIR)/.venv
PYTHON ?= python3

# Use the project venv when there is one
ifneq ($(wildcard $(VENV)/bin/python),)
  export PATH := $(VENV)/bin:$(PATH)
  PYTHON := $(VENV)/bin/python
endif

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
CC ?= cc

# A unit is linted on its own until gv_top instantiates it, so several top
# modules are expected while the design comes together.
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Wno-MULTITOP rtl/lint/verilator.vlt
# The BUILD parameter is an enum, and slang only takes its number with this option
SLANG_LINT := $(SLANG) --quiet --relax-enum-conversions -Werror

.PHONY: ci lint elab test formal model synth synth-timing pnr pnr-report gates mutants clean tools

# Every check runs even after one fails, so a CI log shows them all. Lint, elaboration and the
# proofs run beside the tests, and their logs are printed when they end.
ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/ci_*.status
	@start=$$SECONDS; \
	for target in lint elab formal; do \
	  ( begin=$$SECONDS; status=0; \
	    $(MAKE) --no-print-directory $$target > $(BUILD_DIR)/ci_$$target.log 2>&1 || status=$$?; \
	    echo "$$status $$((SECONDS - begin))" > $(BUILD_DIR)/ci_$$target.status ) & \
	done; \
	failed=""; passed=0; times=""; \
	for target in test mutants; do \
	  begin=$$SECONDS; \
	  if $(MAKE) --no-print-directory $$target; then passed=$$((passed + 1)); else failed="$$failed $$target"; fi; \
	  times="$$times $$target=$$((SECONDS - begin))"; \
	done; \
	wait; \
	for target in lint elab formal; do \
	  cat $(BUILD_DIR)/ci_$$target.log; \
	  read status seconds < $(BUILD_DIR)/ci_$$target.status || { status=1; seconds=0; }; \
	  if [ "$$status" = 0 ]; then passed=$$((passed + 1)); else failed="$$failed $$target"; fi; \
	  times="$$times $$target=$$seconds"; \
	done; \
	echo "ci: seconds per check:$$times, $$((SECONDS - start)) in all"; \
	set -- $$failed; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed" >&2; fi; \
	echo "ci: $$passed passed, $$# failed"; \
	[ -z "$$failed" ]

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

# Verilator and slang on both builds, and on the large build over macro tiles
lint: tools
	@for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR_LINT) -F rtl/gv_$$build.f; \
	  echo "lint: slang $$build"; \
	  $(SLANG_LINT) -F rtl/gv_$$build.f; \
	done
	@echo "lint: verilator large with macros"
	@$(VERILATOR_LINT) -DGV_ASAP7_MACROS -F rtl/gv_large.f -F rtl/gv_macros.f
	@echo "lint: slang large with macros"
	@$(SLANG_LINT) -DGV_ASAP7_MACROS -F rtl/gv_large.f -F rtl/gv_macros.f

# Yosys structural checks of gv_top in both builds
elab: tools
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  GV_FILELIST=rtl/gv_$$build.f GV_ELAB_DIR=$(BUILD_DIR)/elab \
	    $(YOSYS) -q -l $(BUILD_DIR)/elab/$$build.log -c rtl/lint/elab.tcl \
	    || { echo "elab: $$build failed, see $(BUILD_DIR)/elab/$$build.log" >&2; exit 1; }; \
	done

# Every unit and top-level test folder, fixed seeds, assertions on (ONLY: test id prefixes)
test: tools
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tb/test_gv_model.py
	@$(PYTHON) dv/run_tests.py --seed $(SEED) --jobs $(JOBS) --build-dir $(BUILD_DIR) $(ONLY)

# Every task of every dv/formal/*/*.sby, each in its own folder; anything but a pass fails
formal:
	@$(PYTHON) dv/formal/run.py --build-dir $(BUILD_DIR)/formal --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT)

# Murphi models, outside CI
model:
	@command -v $(RUMUR) > /dev/null || { echo "missing tool: $(RUMUR) (apt package rumur)" >&2; exit 1; }
	MODEL_TIMEOUT=$(MODEL_TIMEOUT) dv/model/run.sh $(BUILD_DIR)/model

# ORFS synthesis of one build over the ASAP7 macros, or of one module alone
# (SYNTH_TOP, with SYNTH_PARAMS="WIDTH 40 DEPTH 64" for other parameters),
# then its slow-corner timing; outside CI
SYNTH_NICKNAME := $(if $(filter gv_top,$(SYNTH_TOP)),gavotte_cc_$(SYNTH_BUILD),$(SYNTH_TOP))
SYNTH_FLOW = $(MAKE) -C $(SYNTH_DIR) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  GV_BUILD=$(SYNTH_BUILD) GV_TOP=$(SYNTH_TOP) GV_TOP_PARAMS="$(SYNTH_PARAMS)" WORK_HOME=$(SYNTH_DIR)
SYNTH_REPORTS = $(SYNTH_DIR)/reports/asap7/$(SYNTH_NICKNAME)/base

synth:
	@[ -n "$${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	@$(MAKE) --no-print-directory synth-timing

# Timing of the last synthesis in SYNTH_DIR, with high-fanout nets buffered
synth-timing:
	@[ -n "$${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	rm -f $(SYNTH_REPORTS)/synth_timing.txt $(SYNTH_REPORTS)/synth_paths.txt
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing
	@$(PYTHON) syn/synth_report.py $(SYNTH_REPORTS)

# Layout of every unit of syn/pnr_units.txt with the stock ORFS flow (PNR_UNITS
# for some of them), then the netlist test; outside CI. Two layouts of four
# threads each run at once while their estimated memory fits in PNR_MEMORY GB.
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_UNITS ?=
PNR_JOBS ?= 2
PNR_CORES ?= 4
PNR_MEMORY ?= 20
PNR_TIMEOUT ?= 21600
PNR_ARGS = --pnr-dir $(PNR_DIR) --units "$(PNR_UNITS)"

pnr:
	@[ -n "$${FLOW_HOME:-}" ] || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@status=0; \
	$(PYTHON) syn/pnr.py run $(PNR_ARGS) --jobs $(PNR_JOBS) --cores $(PNR_CORES) \
	  --memory $(PNR_MEMORY) --timeout $(PNR_TIMEOUT) || status=1; \
	$(MAKE) --no-print-directory gates || status=1; \
	exit $$status

# The table again from the runs in PNR_DIR
pnr-report:
	@$(PYTHON) syn/pnr.py report $(PNR_ARGS)

# The synthesized netlist of SYNTH_DIR in Icarus: reset from X with the inputs idle, and one
# top-level test against the model (GATES_TEST); outside CI
GATES_NETLIST ?= $(SYNTH_DIR)/results/asap7/gavotte_cc_$(SYNTH_BUILD)/base/1_2_yosys.v
GATES_TEST ?= test_order.OrderMarksPastQueuedCuts
GATES_IDLE_CYCLES ?= 1000

gates:
	@$(PYTHON) dv/gates/run.py --netlist $(GATES_NETLIST) --build-dir $(BUILD_DIR)/gates \
	  --build $(SYNTH_BUILD) --test $(GATES_TEST) --seed $(SEED) --idle-cycles $(GATES_IDLE_CYCLES) --jobs $(JOBS)

# Each mutant builds its models in its own job slot
mutants:
	@GV_JOBS=$$(( ($(JOBS) + 3) / 4 )) $(PYTHON) dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants --seed $(SEED) --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
