# gv_fifo in its flop form, its RAM form, and its RAM form over macro tiles
# (128x64 register files, and one 32x46 at the smallest RAM depth)
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=flop
	$(MAKE) VARIANT=ram
	$(MAKE) VARIANT=macro
	$(MAKE) VARIANT=macro_shallow
else
COCOTB_TOPLEVEL := gv_fifo
COCOTB_TEST_MODULES := test_gv_fifo
ifeq ($(VARIANT),flop)
  PARAMS := WIDTH=8 DEPTH=5
else ifeq ($(VARIANT),ram)
  PARAMS := WIDTH=64 DEPTH=100
else ifeq ($(VARIANT),macro)
  PARAMS := WIDTH=40 DEPTH=300
  GV_MACROS := 1
else
  PARAMS := WIDTH=16 DEPTH=32
  GV_MACROS := 1
endif
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv
include ../../common.mk
export GV_MACROS
endif
