# Miss unit with a lane stand-in and an AXI store model
COCOTB_TOPLEVEL := tb_ctx_miss
COCOTB_TEST_MODULES := test_ctx_miss
RTL_SOURCES := gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_order_alloc.sv gv_order_lists.sv gv_order_pick.sv gv_order_stream.sv gv_order_queue.sv gv_miss_pkg.sv gv_miss_table.sv gv_miss_read.sv gv_ctx_wb.sv gv_ctx_miss.sv
TB_SOURCES := $(CURDIR)/tb_ctx_miss.sv
include ../../common.mk
