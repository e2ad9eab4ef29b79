// ASAP7 macro tiles and their simulation models, used with +define GV_ASAP7_MACROS
gv_ram_1rw_tile.sv
macros/gv_macro_1rw_model.sv
macros/gv_macro_1r1w_model.sv
macros/fakeram7_64x21.sv
macros/fakeram7_64x25.sv
macros/fakeram7_64x28.sv
macros/fakeram7_128x64.sv
macros/fakeram7_256x32.sv
macros/fakeram7_256x34.sv
macros/fakeram7_256x256.sv
macros/fakeram7_2048x39.sv
macros/fakeregfile_128x64.sv
