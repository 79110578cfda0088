+incdir+rtl
rtl/elw_ram_macro_pkg.sv
rtl/elw_ram_1rw_macro.sv
rtl/elw_ram_1r1w_macro.sv
rtl/elw_ram_tile_select.sv
rtl/elw_ram_1rw_tiles.sv
rtl/elw_ram_1r1w_tiles.sv
