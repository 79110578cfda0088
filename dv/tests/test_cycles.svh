// Build-cycle test

// DBA plus placement for 1,024 backlogged queues, with every map of every channel at the most
// grant records the slot budget allows, 8 rounds per tier and every round granting. The figure
// of each map is taken at the ports: the core cycles from the core clock edge at which
// frame_start_o is seen high to the first edge at which m_grant_tvalid_o shows the header of the
// normal map built at that tick. It includes the tick synchronizer, the table swap cycle and the
// seal, so it bounds DBA plus placement from above. It measures 12 frames unless another count
// is asked for with +frames.
task automatic test_cycles();
  localparam int unsigned SLOT_LIMIT = MAX_GRANTS;
  localparam int unsigned ONUS = 64;
  localparam int unsigned QUEUES_PER_ONU = NUM_QUEUES / ONUS;
  bit [1:0] channels;
  int unsigned queue;
  longint unsigned first_build;
  longint unsigned first;
  longint unsigned last;
  int unsigned records;
  int unsigned fewest;
  longint unsigned fewest_frame;
  int unsigned measured_frames;

  if (!$value$plusargs("frames=%d", measured_frames)) measured_frames = 12;
  setup_profiles();
  reg_write(REG_ROUND_LIMIT, 32'd8);
  reg_write(REG_QUANTUM, 32'd1);
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});

  // Sixty-four ONUs of 16 queues, half of them on each channel, so each channel has 512 queues
  // for its 512 slots. Host EqD writes take effect eight per frame and block each ONU for its
  // frame, so few ONUs let the maps reach the slot limit once the writes are through.
  for (int o = 0; o < ONUS; o++) begin
    channels = (NUM_CHANNELS == 1 || o % 2 == 0) ? 2'b01 : 2'b10;
    add_random_onu(o, o % 4, channels);
    for (int k = 0; k < QUEUES_PER_ONU; k++) begin
      queue = QUEUES_PER_ONU * o + k;
      add_queue(queue, o, (k % 2 == 0) ? TIER_NON_ASSURED : TIER_BEST_EFFORT, policy_of(
                channels, queue), 1, 0, 512, 4, 64, 0, 1);
    end
  end

  start_building();
  first_build_after_tick(first_build);
  wait_ticks(2 * env.tables.map_lead + measured_frames + 3);

  // Count grant records once every queue has reported, because before that only polls are granted
  info("cycles: grant records of every map");
  first = first_build + 2 * env.tables.map_lead + 2;
  last = latest_settled();
  fewest = MAX_GRANTS;
  fewest_frame = first;
  for (longint unsigned f = first; f <= last; f++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      records = grant_records(c, f);
      if (records < fewest) begin
        fewest = records;
        fewest_frame = f;
      end
    end
  end
  check(fewest == SLOT_LIMIT, $sformatf(
        "fewest grant records %0d in frame %0d of frames %0d to %0d, every map should hold %0d",
        fewest,
        fewest_frame,
        first,
        last,
        SLOT_LIMIT
        ));

  info("cycles: build figure of every map");
  check(
      env.measure.emission_count == env.maps_compared && env.maps_compared >= measured_frames *
        NUM_CHANNELS,
      $sformatf(
      "%0d build figures taken for %0d settled maps", env.measure.emission_count, env.maps_compared
      ));
  check(env.measure.emission_over_budget == 0, $sformatf(
        "%0d maps built later than %0d core cycles, the largest %0d in frame %0d",
        env.measure.emission_over_budget,
        BUILD_BUDGET,
        env.measure.emission_max,
        env.measure.emission_max_frame
        ));
  expect_outcomes(measured_frames * NUM_CHANNELS);
  expect_strobes();
  cycles_overrun();
  expect_outcomes(measured_frames * NUM_CHANNELS, 0, NUM_CHANNELS);
  expect_strobes();
endtask

// Build one frame under the shortest map deadline, which these builds cannot meet. A build not
// done by the deadline loses its map with EVT_BUILD_OVERRUN and sends nothing of it.
task automatic cycles_overrun();
  localparam int unsigned SHORT_DEADLINE = 1000;
  localparam int unsigned NORMAL_DEADLINE = 60_000;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  longint unsigned frame;
  elw_tb_frame_maps maps;
  int unsigned lost;

  // Empty the event FIFO just before the tick, so the overrun events find room
  info("cycles: one build under a map deadline of 1,000 core cycles");
  wait_word(20_000);
  reg_write(REG_MAP_DEADLINE, SHORT_DEADLINE);
  wait_word(47_000);
  drain_events(types, ids);
  wait_ticks(1);
  frame = latest_build();
  wait_core(2 * SHORT_DEADLINE);
  drain_events(types, ids);
  wait_word(20_000);
  reg_write(REG_MAP_DEADLINE, NORMAL_DEADLINE);
  wait_ticks(2);
  lost = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    maps = env.sinks[c].state(frame);
    check(
        maps.finalized && maps.outcome == COMMIT_LOST && maps.normal.size() == 0 &&
              maps.fallback.size() == 0 && maps.aborts == 0,
        $sformatf(
        "channel %0d frame %0d built past the deadline: outcome %0d, %0d records, %0d fallback records, %0d aborts",
        c,
        frame,
        maps.outcome,
        maps.normal.size(),
        maps.fallback.size(),
        maps.aborts
        ));
    check(count_events(types, ids, EVT_BUILD_OVERRUN, c) == 1, $sformatf(
          "EVT_BUILD_OVERRUN raised %0d times for channel %0d",
          count_events(
              types, ids, EVT_BUILD_OVERRUN, c
          ),
          c
          ));
    if (maps.outcome == COMMIT_LOST) lost++;
  end
  info($sformatf("cycles: %0d maps of frame %0d lost past the deadline", lost, frame));
  wait_ticks(env.tables.map_lead);
endtask
