# Gavotte-CC lint, elaboration, tests and flows

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILDS := large small
BUILD_DIR ?= $(CURDIR)/build
SYNTH_DIR ?= /tmp/gv-build
SYNTH_BUILD ?= large
SEED ?= 1
TEST_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
MODEL_TIMEOUT ?= 300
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

.PHONY: ci lint elab test model synth mutants clean tools

# Every check runs even after one fails, so a CI log shows them all
ci:
	@failed=""; \
	for target in lint test elab mutants; do \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed" >&2; exit 1; fi; \
	echo "ci: all checks passed"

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

# Every unit and top-level test folder, fixed seeds, assertions on
test: tools
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tb/test_gv_model.py
	@$(PYTHON) dv/run_tests.py --seed $(SEED) --jobs $(TEST_JOBS) --build-dir $(BUILD_DIR)

# Murphi models, outside CI
model:
	@command -v $(RUMUR) > /dev/null || { echo "missing tool: $(RUMUR) (apt package rumur)" >&2; exit 1; }
	MODEL_TIMEOUT=$(MODEL_TIMEOUT) dv/model/run.sh $(BUILD_DIR)/model

# ORFS synthesis of one build over the ASAP7 macros, outside CI
synth:
	@[ -n "$${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(MAKE) -C $(SYNTH_DIR) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk GV_BUILD=$(SYNTH_BUILD) WORK_HOME=$(SYNTH_DIR) synth
	@$(PYTHON) syn/cell_count.py $(SYNTH_DIR)/reports/asap7/gavotte_cc_$(SYNTH_BUILD)/base/synth_stat.txt

mutants:
	@$(PYTHON) dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants --seed $(SEED)

clean:
	rm -rf $(BUILD_DIR)
