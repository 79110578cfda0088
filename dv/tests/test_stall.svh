// Framer stall test

localparam int unsigned STALL_REGION_OFFSET = 30_000;

// Check that a settled fallback map carries fixed grants only
task automatic check_fixed_only(int unsigned channel, longint unsigned frame);
  elw_tb_frame_maps maps;
  map_grant_t grant;
  bit ok;
  maps = env.sinks[channel].state(frame);
  ok   = 1;
  foreach (maps.fallback[i]) begin
    if (maps.fallback[i][63:60] != MAP_GRANT) continue;
    grant = map_grant_t'(maps.fallback[i]);
    if (!grant.flags.fixed) ok = 0;
  end
  check(ok, $sformatf("fallback of frame %0d carries fixed grants only", frame));
endtask

// Book requests of fronthaul queue 100 that only the occurrence in one frame can meet
task automatic stall_book(longint unsigned frame, int unsigned count);
  verdict_rec_t verdict;
  longint unsigned latency;
  u_du.wait_safe();
  check(model.last_built_frame() < frame, $sformatf(
        "frame %0d still open for booking, frame %0d is built", frame, model.last_built_frame()));
  for (int i = 0; i < count; i++)
    coop_post(100, 50, coop_ns_until(frame, STALL_REGION_OFFSET + 600));
  for (int i = 0; i < count; i++) begin
    u_du.wait_verdict(verdict, latency);
    check(verdict.admit && verdict.channel == 0 && commit_verdict_frame(verdict) == frame,
          $sformatf("request due in frame %0d booked there, verdict %016h", frame, 64'(verdict)));
  end
  u_du.wait_all_verdicts();
endtask

// Framer stalled past the deadline: abort, fallback, lost frame with its fronthaul bookings, and
// service resumes
task automatic test_stall();
  longint unsigned fallback_frame;
  longint unsigned lost_frame;
  int unsigned served_before;
  int unsigned normal_before;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  bit [31:0] data;
  int unsigned misses;
  int unsigned entry;

  setup_basic();
  reg_write(REG_MAP_DEADLINE, 32'd30_000);

  // Fronthaul queue 100 of ONU 19 on channel 0, after the fixed entries there
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  add_onu(19, 3, channels_of(19), $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
  coop_add_queue(100, 19, 4000, 32_000);
  entry = 0;
  for (int o = 0; o < 4; o++) if (channels_of(o) != 2'b10) entry++;
  add_periodic(0, entry, PERIODIC_FRONTHAUL, 100, 19, STALL_REGION_OFFSET, 1000);
  reg_write(REG_IRQ_MASK, 32'((1 << IRQ_MAP_FALLBACK) | (1 << IRQ_MAP_LOST)));
  start_building();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode = READY_RANDOM;
    env.sinks[c].ready_percent = 60;
  end
  coop_load_time();
  wait_ticks(env.tables.map_lead + 3);
  drain_events(types, ids);

  info("stall: past the deadline, recovered within the frame");
  fallback_frame = latest_build() + 2;
  env.sinks[0].ready_mode = READY_STALL;
  env.sinks[0].stall_frame = fallback_frame;
  env.sinks[0].stall_cycles = 45_000;
  env.sinks[0].stall_armed = 1;
  wait_ticks(4);
  check(env.sinks[0].state(fallback_frame).outcome == COMMIT_FALLBACK, $sformatf(
        "frame %0d committed as a fallback", fallback_frame));
  check_fixed_only(0, fallback_frame);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_MAP_FALLBACK, 0) == 1, "EVT_MAP_FALLBACK raised once");
  u_host.read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_MAP_FALLBACK), 32'(1 << IRQ_MAP_FALLBACK));
  check(irq === 1'b1, "irq_o high for a fallback");
  reg_write(REG_IRQ_STATUS, 32'hFF);

  info("stall: past the next tick, the frame and its bookings are lost");
  lost_frame = latest_build() + 2;
  env.sinks[0].stall_frame = lost_frame;
  env.sinks[0].stall_cycles = 80_000;
  env.sinks[0].stall_armed = 1;
  stall_book(lost_frame, 3);
  wait_ticks(4);
  check(env.sinks[0].state(lost_frame).outcome == COMMIT_LOST, $sformatf(
        "frame %0d lost", lost_frame));
  drain_events(types, ids);
  check(count_events(types, ids, EVT_MAP_LOST, 0) == 1, "EVT_MAP_LOST raised once");
  check(count_events(types, ids, EVT_BOOKING_LOST, 100) == 1 && model.event_count(
        EVT_BOOKING_LOST, 100) == 1, $sformatf(
        "EVT_BOOKING_LOST for queue 100 raised %0d times, model %0d",
        count_events(
            types, ids, EVT_BOOKING_LOST, 100
        ),
        model.event_count(
            EVT_BOOKING_LOST, 100
        )
        ));
  coop_read_misses(100, misses);
  check(misses == model.queue_deadline_misses(100) && misses == 1, $sformatf(
        "queue 100 counts %0d deadline misses, model %0d", misses, model.queue_deadline_misses(100)
        ));
  check(env.coop.dropped == 3, $sformatf(
        "%0d bookings dropped with the lost map, 3 expected", env.coop.dropped));
  u_host.read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_MAP_LOST), 32'(1 << IRQ_MAP_LOST));

  info("stall: dropped grants are served again");
  env.sinks[0].ready_mode = READY_RANDOM;
  served_before = dynamic_so_far(9);
  normal_before = env.measure.outcomes[COMMIT_NORMAL];
  wait_ticks(env.tables.map_lead + 4);
  check(dynamic_so_far(9) > served_before, "queue 9 granted again after the fallback and loss");
  check(env.measure.outcomes[COMMIT_NORMAL] >= normal_before + 4 * NUM_CHANNELS,
        "maps keep flowing after the stalls");
  expect_outcomes(6 * NUM_CHANNELS, 1, 1);
  expect_strobes();
  reg_read(REG_STATUS, data);
  check(data[0], "block still enabled after the stalls");
endtask
