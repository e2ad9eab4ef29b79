// Sweeper unit testbench sources
../../../rtl/gv_pkg.sv
../../../rtl/gv_sweeper.sv
