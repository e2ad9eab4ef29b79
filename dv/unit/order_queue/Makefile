# Ordering queue at full size, small enough to fill its store and wrap its free list often, and
# the proof harness properties as concurrent SVA under random legal stimulus
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=full
	$(MAKE) VARIANT=small
	$(MAKE) VARIANT=sva sva
else ifeq ($(VARIANT),sva)
DV_DIR := $(abspath ../..)
RTL_DIR := $(abspath ../../../rtl)
GV_BUILD_DIR ?= $(abspath ../../../build)
SEED ?= 1
SVA_DIR := $(GV_BUILD_DIR)/sim/unit_order_queue_sva
SVA_SOURCES := $(addprefix $(RTL_DIR)/,gv_pkg.sv gv_ram_1r1w.sv gv_order_alloc.sv gv_order_lists.sv \
  gv_order_pick.sv gv_order_stream.sv gv_order_queue.sv) \
  $(DV_DIR)/formal/order_queue/gv_order_queue_formal.sv \
  $(DV_DIR)/formal/order_queue/gv_order_queue_formal_tb.sv
sva:
	mkdir -p $(GV_BUILD_DIR)/sim
	for config in "2 4 1 1" "4 16 4 2" "72 256 64 4"; do \
	  set -- $$config; \
	  model=$(SVA_DIR)_$$1; \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
	    --x-assign unique --x-initial unique --top-module gv_order_queue_formal_tb \
	    -GLISTS=$$1 -GENTRIES=$$2 -GRESERVE=$$3 -GOUT_DEPTH=$$4 \
	    -Mdir $$model $(SVA_SOURCES) > $$model.log 2>&1 || { cat $$model.log; exit 1; }; \
	  $$model/Vgv_order_queue_formal_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) || exit 1; \
	done
else
COCOTB_TOPLEVEL := gv_order_queue
COCOTB_TEST_MODULES := test_order_queue
ifeq ($(VARIANT),small)
  OQ_LISTS := 4
  OQ_ENTRIES := 16
  OQ_RESERVE := 4
  OQ_OUT_DEPTH := 2
else
  OQ_LISTS := 72
  OQ_ENTRIES := 256
  OQ_RESERVE := 64
  OQ_OUT_DEPTH := 4
endif
export OQ_LISTS OQ_ENTRIES OQ_RESERVE OQ_OUT_DEPTH
PARAMS := PARK_W=105 LISTS=$(OQ_LISTS) ENTRIES=$(OQ_ENTRIES) RESERVE=$(OQ_RESERVE) OUT_DEPTH=$(OQ_OUT_DEPTH)
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv gv_order_alloc.sv gv_order_lists.sv gv_order_pick.sv gv_order_stream.sv gv_order_queue.sv
include ../../common.mk
endif
