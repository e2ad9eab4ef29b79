# gv_rx_intake against a model of its classification, ready and hand-over to lane F
COCOTB_TOPLEVEL := gv_rx_intake
COCOTB_TEST_MODULES := test_rx_intake
RTL_SOURCES := gv_pkg.sv gv_rx_intake.sv
include ../../common.mk
