# Transmit scheduler: full size, a small wheel for the horizon cases, and the proof
# harness properties as concurrent SVA under random legal stimulus
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=full
	$(MAKE) VARIANT=small
	$(MAKE) VARIANT=sva sva
else ifeq ($(VARIANT),sva)
DV_DIR := $(abspath ../..)
GV_BUILD_DIR ?= $(abspath ../../../build)
SEED ?= 1
SVA_DIR := $(GV_BUILD_DIR)/sim/unit_wheel_sva
SVA_SOURCES := $(addprefix $(CURDIR)/,$(filter-out -%,$(shell sed -e 's://.*$$::' wheel.f))) \
  $(DV_DIR)/formal/wheel/gv_wheel_formal.sv $(DV_DIR)/formal/wheel/gv_wheel_formal_tb.sv
sva:
	mkdir -p $(GV_BUILD_DIR)/sim
	for config in "2 6 20" "3 6 40"; do \
	  set -- $$config; \
	  model=$(SVA_DIR)_$$1; \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
	    --x-assign unique --x-initial unique --top-module gv_wheel_formal_tb \
	    -GSLOT_BITS=$$1 -GPERIOD_BITS=$$2 -GPROGRESS=$$3 \
	    -Mdir $$model $(SVA_SOURCES) > $$model.log 2>&1 || { cat $$model.log; exit 1; }; \
	  $$model/Vgv_wheel_formal_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) || exit 1; \
	done
else
COCOTB_TOPLEVEL := gv_tx_harness
RTL_FILELIST := $(CURDIR)/wheel.f
TB_SOURCES := $(CURDIR)/gv_tx_harness.sv
ifeq ($(VARIANT),full)
  COCOTB_TEST_MODULES := test_wheel,test_walk
else
  COCOTB_TEST_MODULES := test_wheel_small
  PARAMS := NODES=256 SLOT_BITS=5 PERIOD_BITS=21
endif
include ../../common.mk
endif
