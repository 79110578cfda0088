+incdir+dv/unit/rng
-f rtl/elw_common.f
rtl/elw_rng_queue.sv
rtl/elw_rng_updates.sv
rtl/elw_rng_filter.sv
rtl/elw_rng_fronthaul.sv
rtl/elw_rng_requests.sv
rtl/elw_rng_events.sv
rtl/elw_rng_window.sv
rtl/elw_rng.sv
dv/unit/rng/tb_rng.sv
