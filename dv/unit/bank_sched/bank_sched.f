// Bank scheduler unit testbench sources
../../../rtl/gv_pkg.sv
../../../rtl/gv_cache_pkg.sv
../../../rtl/gv_bank_sched.sv
