[tasks]
slots4
slots8

[options]
mode bmc
slots4: depth 16
slots8: depth 16

[engines]
smtbmc bitwuzla

[script]
slots4: read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_slot_lists.sv gv_wheel_cursor.sv gv_wheel_cascade.sv gv_wheel_levels.sv gv_wheel_formal.sv -G NODES=8 -G SLOT_BITS=2 -G PERIOD_BITS=5 -G AHEAD_MAX=40 -G BEHIND_MAX=4 -G PROGRESS=12 -G TIME_W=10 -G BANK_DEPTH=2 --top gv_wheel_formal
slots8: read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_ram_1r1w.sv gv_fifo.sv gv_slot_lists.sv gv_wheel_cursor.sv gv_wheel_cascade.sv gv_wheel_levels.sv gv_wheel_formal.sv -G NODES=8 -G SLOT_BITS=3 -G PERIOD_BITS=5 -G AHEAD_MAX=80 -G BEHIND_MAX=4 -G PROGRESS=16 -G TIME_W=10 -G BANK_DEPTH=2 --top gv_wheel_formal
prep -top gv_wheel_formal
memory_map
opt -fast

[files]
../../../rtl/gv_pkg.sv
../../../rtl/gv_ram_1r1w.sv
../../../rtl/gv_fifo.sv
../../../rtl/gv_slot_lists.sv
../../../rtl/gv_wheel_cursor.sv
../../../rtl/gv_wheel_cascade.sv
../../../rtl/gv_wheel_levels.sv
gv_wheel_formal.sv
