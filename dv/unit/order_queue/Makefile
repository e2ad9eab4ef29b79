# Ordering queue at full size, and small enough to fill its store and wrap its free list often
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=full
	$(MAKE) VARIANT=small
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
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_order_alloc.sv gv_order_lists.sv gv_order_pick.sv gv_order_queue.sv
include ../../common.mk
endif
