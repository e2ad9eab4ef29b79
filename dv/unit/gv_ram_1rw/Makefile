# gv_ram_1rw as flops and over the macro shapes chosen for a few sizes
ifeq ($(VARIANT),)
all:
	$(MAKE) VARIANT=flop
	$(MAKE) VARIANT=macro_narrow
	$(MAKE) VARIANT=macro_wide
else
COCOTB_TOPLEVEL := gv_ram_1rw
COCOTB_TEST_MODULES := test_gv_ram_1rw
ifeq ($(VARIANT),flop)
  PARAMS := WIDTH=16 DEPTH=200
else ifeq ($(VARIANT),macro_narrow)
  PARAMS := WIDTH=34 DEPTH=600
  GV_MACROS := 1
else
  PARAMS := WIDTH=70 DEPTH=100
  GV_MACROS := 1
endif
RTL_SOURCES := gv_pkg.sv gv_ram_1rw.sv
include ../../common.mk
endif
