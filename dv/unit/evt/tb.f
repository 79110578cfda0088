-f rtl/elw_common.f
rtl/elw_evt_arbiter.sv
rtl/elw_evt_queue_stats.sv
rtl/elw_evt_onu_stats.sv
rtl/elw_evt_fifo.sv
rtl/elw_evt.sv
dv/unit/evt/tb_evt.sv
