# gv_ram_1r1w as flops, over one register-file tile row, and over several rows
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=flop
	$(MAKE) VARIANT=macro
	$(MAKE) VARIANT=macro_rows
else
COCOTB_TOPLEVEL := gv_ram_1r1w
COCOTB_TEST_MODULES := test_gv_ram_1r1w
ifeq ($(VARIANT),flop)
  PARAMS := WIDTH=24 DEPTH=100
else ifeq ($(VARIANT),macro)
  PARAMS := WIDTH=100 DEPTH=128
  GV_MACROS := 1
else
  PARAMS := WIDTH=38 DEPTH=700
  GV_MACROS := 1
endif
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv
include ../../common.mk
endif
