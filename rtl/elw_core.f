-f rtl/elw_common.f
rtl/elw_regs.sv
rtl/elw_tod.sv
rtl/elw_rpt.sv
rtl/elw_sla.sv
rtl/elw_dba.sv
rtl/elw_cts.sv
rtl/elw_plc.sv
rtl/elw_rng.sv
rtl/elw_map.sv
rtl/elw_brx.sv
rtl/elw_evt.sv
rtl/elw_top.sv
