# Top-level tests of gv_top (cocotb and pyuvm on Verilator)

COCOTB_TOPLEVEL = gv_top
GV_BUILD_PARAM = 1
GV_BUILD ?= large
VARIANT ?= $(GV_BUILD)

SUITE_LARGE = test_regs,test_cmd,test_np,test_rp,test_tx,test_reset,test_errors,test_perf,test_order,test_hold,test_mix,test_targets,test_review,test_cuts,test_arb,test_rp_order
SUITE_SMALL = test_miss,test_loop,test_sweep,test_slow,test_race,test_cache_cases,test_incast,test_np_sweep
COCOTB_TEST_MODULES ?= $(SUITE_LARGE)
SUITE_JOBS ?= $(shell nproc)

export GV_BUILD
export GV_SEED = $(SEED)
export GV_MEASURE ?= 0
PYTHONPATH := $(abspath ../tb)

# Every test runs in its own simulator process, so an RTL assertion fails only its own test
RUN_SUITE = python3 run_suite.py --jobs $(SUITE_JOBS) --out $(GV_BUILD_DIR)/suite \
  $(if $(SEED),SEED=$(SEED)) GV_BUILD_DIR=$(GV_BUILD_DIR)

# Both builds compile at once and share one pool of test processes
suite:
	$(RUN_SUITE) --suite large:$(SUITE_LARGE) --suite small:$(SUITE_SMALL)

large:
	$(RUN_SUITE) --suite large:$(SUITE_LARGE)

small:
	$(RUN_SUITE) --suite small:$(SUITE_SMALL)

measure:
	$(RUN_SUITE) --timeout 7200 --suite large/measure_large:test_measure \
	  --suite small/measure_small:test_loop GV_MEASURE=1

.PHONY: suite suites large small measure

include ../common.mk

.DEFAULT_GOAL := suite

# The suites of a full run, as dv/run_tests.py takes them
suites:
	@echo large:$(SUITE_LARGE) small:$(SUITE_SMALL)
