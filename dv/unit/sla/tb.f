+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_ram_1rw.sv
rtl/elw_ram_1r1w.sv
rtl/elw_sla_check.sv
rtl/elw_sla.sv
dv/unit/sla/tb_sla.sv
