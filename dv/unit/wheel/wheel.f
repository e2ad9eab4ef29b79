// Transmit scheduler unit testbench sources
../../../rtl/gv_pkg.sv
../../../rtl/gv_ram_1r1w.sv
../../../rtl/gv_fifo.sv
../../../rtl/gv_timebase.sv
../../../rtl/gv_slot_lists.sv
../../../rtl/gv_ready_lists.sv
../../../rtl/gv_node_pool.sv
../../../rtl/gv_wheel_cursor.sv
../../../rtl/gv_wheel_cascade.sv
../../../rtl/gv_wheel_levels.sv
../../../rtl/gv_wheel.sv
../../../rtl/gv_tombstones.sv
../../../rtl/gv_tc_arb.sv
