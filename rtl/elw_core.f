-f rtl/elw_common.f
rtl/elw_regs_pkg.sv
rtl/elw_regs_axi.sv
rtl/elw_regs_bus.sv
rtl/elw_regs_seq.sv
rtl/elw_regs_tables.sv
rtl/elw_regs_decode.sv
rtl/elw_regs_config.sv
rtl/elw_regs.sv
rtl/elw_tod.sv
rtl/elw_rpt.sv
rtl/elw_sla_check.sv
rtl/elw_sla.sv
rtl/elw_dba_accum.sv
rtl/elw_dba_ahead.sv
rtl/elw_dba_ctrl.sv
rtl/elw_dba_grant.sv
rtl/elw_dba_pass.sv
rtl/elw_dba_scan.sv
rtl/elw_dba_sweep.sv
rtl/elw_dba.sv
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
rtl/elw_plc_steps.sv
rtl/elw_plc_table.sv
rtl/elw_plc_check.sv
rtl/elw_plc_gaps.sv
rtl/elw_plc_reserve.sv
rtl/elw_plc_sweep.sv
rtl/elw_plc_appends.sv
rtl/elw_plc_cursor.sv
rtl/elw_plc_merge.sv
rtl/elw_plc_lengths.sv
rtl/elw_plc.sv
rtl/elw_rng_queue.sv
rtl/elw_rng_updates.sv
rtl/elw_rng_filter.sv
rtl/elw_rng_fronthaul.sv
rtl/elw_rng_requests.sv
rtl/elw_rng_events.sv
rtl/elw_rng_window.sv
rtl/elw_rng.sv
rtl/elw_map_reader.sv
rtl/elw_map_track.sv
rtl/elw_map_port.sv
rtl/elw_map_events.sv
rtl/elw_map_emit.sv
rtl/elw_map_replay.sv
rtl/elw_map.sv
rtl/elw_brx_pkg.sv
rtl/elw_brx_table.sv
rtl/elw_brx_track.sv
rtl/elw_brx_arm.sv
rtl/elw_brx_slots.sv
rtl/elw_brx_result.sv
rtl/elw_brx.sv
rtl/elw_evt_arbiter.sv
rtl/elw_evt_queue_stats.sv
rtl/elw_evt_onu_stats.sv
rtl/elw_evt_fifo.sv
rtl/elw_evt.sv
rtl/elw_top.sv
