// Assured-rate test

// Fixed plus assured queues and gaps shorter than one allocation, over 64 frames unless a
// shorter run is asked for with +frames
task automatic test_assured();
  localparam int unsigned SPACING = 1100;
  localparam int unsigned FIXED_LENGTH = 300;
  localparam int unsigned FIXED_ENTRIES = 42;
  int unsigned measured_frames;
  int unsigned entry;
  longint unsigned first_frame;
  longint unsigned last_frame;

  if (!$value$plusargs("frames=%d", measured_frames)) measured_frames = 64;
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});

  // Fixed entries every 1,100 words, three per ONU, leaving gaps of about 740 free words
  for (int o = 0; o < FIXED_ENTRIES / 3; o++) begin
    add_random_onu(o, (o % 2 == 0) ? 0 : 2, 2'b01);
    add_queue(4 * o, o, TIER_NON_ASSURED, POLICY_CH0, 16, 3 * FIXED_LENGTH, 4 * FIXED_LENGTH, 0,
              3 * FIXED_LENGTH, 0, 1);
    env.measure.add_assured(4 * o, 3 * FIXED_LENGTH, env.tables.overhead_shadow(o % 2 == 0 ? 0 : 2
                            ));
  end
  for (entry = 0; entry < FIXED_ENTRIES; entry++) begin
    add_periodic(0, entry, PERIODIC_FIXED, 4 * (entry / 3), entry / 3, 600 + SPACING * entry,
                 FIXED_LENGTH);
  end

  // Fixed 50 plus assured 50 under a maximum of 120 words
  add_random_onu(14, 0, 2'b01);
  add_queue(56, 14, TIER_NON_ASSURED, POLICY_CH0, 16, 50, 240, 50, 120, 0, 1);
  add_periodic(0, FIXED_ENTRIES, PERIODIC_FIXED, 56, 14, 600 + SPACING * FIXED_ENTRIES, 50);
  env.measure.add_assured(56, 100, env.tables.overhead_shadow(0));

  // Assured queues, one larger than any gap
  add_random_onu(15, 0, 2'b01);
  add_queue(60, 15, TIER_NON_ASSURED, POLICY_CH0, 16, 0, 1800, 781, 900, 0, 1);
  env.measure.add_assured(60, 781, env.tables.overhead_shadow(0));
  add_random_onu(16, 2, 2'b01);
  add_queue(64, 16, TIER_NON_ASSURED, POLICY_CH0, 16, 0, 1000, 400, 500, 0, 1);
  env.measure.add_assured(64, 400, env.tables.overhead_shadow(2));
  add_random_onu(17, 3, 2'b01);
  add_queue(68, 17, TIER_NON_ASSURED, POLICY_CH0, 16, 0, 600, 200, 300, 0, 1);
  env.measure.add_assured(68, 200, env.tables.overhead_shadow(3));
  add_random_onu(18, 1, 2'b01);
  add_queue(72, 18, TIER_NON_ASSURED, POLICY_CH0, 16, 0, 400, 100, 200, 0, 1);
  add_queue(73, 18, TIER_NON_ASSURED, POLICY_CH0, 16, 0, 400, 150, 200, 0, 1);
  env.measure.add_assured(72, 100, env.tables.overhead_shadow(1));
  env.measure.add_assured(73, 150, env.tables.overhead_shadow(1));

  // Best-effort background with full backlog
  for (int o = 19; o < 41; o++) begin
    add_random_onu(o, o % 4, 2'b01);
    add_queue(4 * o, o, TIER_BEST_EFFORT, POLICY_CH0, 1 + $urandom_range(99, 0), 0, 2000, 0, 2000,
              0, 1);
    add_queue(4 * o + 1, o, TIER_BEST_EFFORT, POLICY_CH0, 1 + $urandom_range(99, 0), 0, 2000, 0,
              2000, 0, 1);
  end

  // Measure maps built once reports have arrived from every queue
  start_building();
  wait_ticks(2 * env.tables.map_lead + 6);
  first_frame = current_frame + env.tables.map_lead + 1;
  info($sformatf("assured: measuring from frame %0d", first_frame));
  wait_ticks(env.tables.map_lead + measured_frames + 10);
  last_frame = current_frame - 2;
  env.measure.check_assured(first_frame, last_frame);
  check(last_frame + 1 >= first_frame + measured_frames + 7, $sformatf(
        "assured rate measured over frames %0d to %0d", first_frame, last_frame));
  check(env.split_grants.exists(60), "the queue larger than any gap was split across gaps");
  if (env.split_grants.exists(60)) begin
    info($sformatf("assured: queue 60 split in %0d maps", env.split_grants[60]));
  end
  expect_outcomes(measured_frames);
  expect_strobes();
endtask
