// Gavotte-CC small build sources
-GBUILD=0
gv_pkg.sv
gv_ram_1r1w.sv
gv_ram_1rw.sv
gv_fifo.sv
gv_timebase.sv
