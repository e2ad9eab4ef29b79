[tasks]
nodes2
nodes4

[options]
mode bmc
# Cut for CI time: step 23 of nodes2 alone took about 19 minutes and step 18 of nodes4 over 20
nodes2: depth 22
nodes4: depth 17

[engines]
smtbmc yices

[script]
nodes2: read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_slot_lists.sv gv_ready_lists.sv gv_node_pool.sv gv_wheel_cursor.sv gv_wheel.sv gv_wheel_formal.sv -G NODES=2 -G SLOT_BITS=2 -G PERIOD_BITS=5 -G AHEAD_MAX=20 -G BEHIND_MAX=4 -G PROGRESS=20 --top gv_wheel_formal
nodes4: read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_slot_lists.sv gv_ready_lists.sv gv_node_pool.sv gv_wheel_cursor.sv gv_wheel.sv gv_wheel_formal.sv -G NODES=4 -G SLOT_BITS=2 -G PERIOD_BITS=5 -G AHEAD_MAX=20 -G BEHIND_MAX=4 -G PROGRESS=20 --top gv_wheel_formal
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
../../../rtl/gv_wheel.sv
gv_wheel_formal.sv
