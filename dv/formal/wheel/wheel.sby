[tasks]
nodes8

[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_slot_lists.sv gv_ready_lists.sv gv_node_pool.sv gv_wheel_cursor.sv gv_wheel_cascade.sv gv_wheel.sv gv_wheel_formal.sv -G NODES=8 -G SLOT_BITS=3 -G PERIOD_BITS=5 -G AHEAD_MAX=70 -G BEHIND_MAX=4 -G PROGRESS=16 --top gv_wheel_formal
prep -top gv_wheel_formal
memory_map
opt -fast

[files]
../../../rtl/gv_pkg.sv
../../../rtl/gv_ram_1r1w.sv
../../../rtl/gv_fifo.sv
../../../rtl/gv_slot_lists.sv
../../../rtl/gv_ready_lists.sv
../../../rtl/gv_node_pool.sv
../../../rtl/gv_wheel_cursor.sv
../../../rtl/gv_wheel_cascade.sv
../../../rtl/gv_wheel.sv
gv_wheel_formal.sv
