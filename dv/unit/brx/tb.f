+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_ram_1r1w.sv
rtl/elw_fifo_sync.sv
rtl/elw_brx.sv
dv/unit/brx/tb_brx.sv
