// Arbiter unit testbench sources
../../../rtl/gv_pkg.sv
../../../rtl/gv_tc_arb.sv
