+incdir+rtl
+incdir+dv/unit/cts
rtl/elw_pkg.sv
rtl/elw_ram_1rw.sv
rtl/elw_ram_1r1w.sv
rtl/elw_fifo_sync.sv
rtl/elw_cts_pkg.sv
rtl/elw_cts_first.sv
rtl/elw_cts_ingest.sv
rtl/elw_cts_multiply.sv
rtl/elw_cts_divide.sv
rtl/elw_cts_convert.sv
rtl/elw_cts_windows.sv
rtl/elw_cts_blocks.sv
rtl/elw_cts_regions.sv
rtl/elw_cts_owed.sv
rtl/elw_cts_credit.sv
rtl/elw_cts_occurrence.sv
rtl/elw_cts_pick.sv
rtl/elw_cts_limits.sv
rtl/elw_cts_walk.sv
rtl/elw_cts_sealed.sv
rtl/elw_cts_owners.sv
rtl/elw_cts_compare.sv
rtl/elw_cts_decide.sv
rtl/elw_cts_issue.sv
rtl/elw_cts_store.sv
rtl/elw_cts_events.sv
rtl/elw_cts_control.sv
rtl/elw_cts.sv
dv/unit/cts/cts_bench.sv
dv/unit/cts/tb_cts.sv
