[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL gv_pkg.sv gv_cache_pkg.sv gv_key_order_formal.sv --top gv_key_order_formal
prep -top gv_key_order_formal

[files]
../../../rtl/gv_pkg.sv
../../../rtl/gv_cache_pkg.sv
gv_key_order_formal.sv
