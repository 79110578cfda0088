// Framer stall test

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

// Framer stalled past the deadline: abort, fallback, lost frame, and service resumes
task automatic test_stall();
  longint unsigned fallback_frame;
  longint unsigned lost_frame;
  int unsigned served_before;
  int unsigned normal_before;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  bit [31:0] data;

  setup_basic();
  reg_write(REG_MAP_DEADLINE, 32'd30_000);
  reg_write(REG_IRQ_MASK, 32'((1 << IRQ_MAP_FALLBACK) | (1 << IRQ_MAP_LOST)));
  start_building();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode = READY_RANDOM;
    env.sinks[c].ready_percent = 60;
  end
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

  info("stall: past the next tick, the frame is lost");
  lost_frame = latest_build() + 2;
  env.sinks[0].stall_frame = lost_frame;
  env.sinks[0].stall_cycles = 80_000;
  env.sinks[0].stall_armed = 1;
  wait_ticks(4);
  check(env.sinks[0].state(lost_frame).outcome == COMMIT_LOST, $sformatf(
        "frame %0d lost", lost_frame));
  drain_events(types, ids);
  check(count_events(types, ids, EVT_MAP_LOST, 0) == 1, "EVT_MAP_LOST raised once");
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
