[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_ram_1r1w.sv gv_order_alloc.sv gv_order_lists.sv gv_order_pick.sv gv_order_stream.sv gv_order_queue.sv gv_order_queue_formal.sv --top gv_order_queue_formal
prep -top gv_order_queue_formal
memory_map
opt -fast

[files]
../../../rtl/gv_pkg.sv
../../../rtl/gv_ram_1r1w.sv
../../../rtl/gv_order_alloc.sv
../../../rtl/gv_order_lists.sv
../../../rtl/gv_order_pick.sv
../../../rtl/gv_order_stream.sv
../../../rtl/gv_order_queue.sv
gv_order_queue_formal.sv
