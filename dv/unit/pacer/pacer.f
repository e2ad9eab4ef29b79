// Pacer unit testbench sources
../../../rtl/gv_pkg.sv
../../../rtl/gv_arith_pkg.sv
../../../rtl/gv_allowance.sv
../../../rtl/gv_pacer.sv
