// Fixed-credit test

// A queue with a fixed grant of 800 words every 8 frames, assured 50 and maximum 200 words per
// frame, under a full frame of best-effort load. Fixed words never exceed the fixed credit,
// dynamic words never exceed the general credit, and the assured pass keeps serving the queue in
// the frames after each fixed grant.
task automatic test_fixed_credit();
  localparam int unsigned QUEUE = 0;
  localparam int unsigned FIXED_LENGTH = 800;
  localparam int unsigned FIXED_PERIOD_LOG2 = 3;
  localparam int unsigned FIXED_RATE = FIXED_LENGTH >> FIXED_PERIOD_LOG2;
  localparam int unsigned ASSURED = 50;
  localparam int unsigned MAXIMUM = 200;
  localparam int unsigned MEASURED_FRAMES = 24;
  bit [1:0] channels;
  longint unsigned first_build;
  longint unsigned measured_first;
  longint unsigned measured_last;
  longint unsigned received_last;
  int unsigned fixed_grants;

  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});

  // Queue under test, in the best-effort tier with the least weight, so only its assured pass
  // serves it against the load
  add_random_onu(0, 0, 2'b01);
  add_queue(QUEUE, 0, TIER_BEST_EFFORT, POLICY_CH0, 1, FIXED_RATE, FIXED_LENGTH, ASSURED, MAXIMUM,
            0, 1);
  add_periodic(0, 0, PERIODIC_FIXED, QUEUE, 0, 20_000, FIXED_LENGTH, FIXED_PERIOD_LOG2, 0);
  env.measure.add_assured(QUEUE, FIXED_RATE + ASSURED, env.tables.overhead_shadow(0));

  // Best-effort load well above the frame on every channel
  for (int o = 1; o < 33; o++) begin
    channels = channels_of(o);
    add_random_onu(o, o % 4, channels);
    add_queue(4 * o, o, TIER_BEST_EFFORT, policy_of(channels, 4 * o), 100 + $urandom_range(155, 0),
              0, 8000, 0, 4000, 0, 1);
  end

  start_building();
  first_build_after_tick(first_build);
  wait_ticks(env.tables.map_lead + MEASURED_FRAMES + 8);

  measured_first = first_build + env.tables.map_lead + 2;
  measured_last  = latest_settled();
  fixed_grants   = 0;
  for (longint unsigned f = first_build; f <= measured_last; f++) begin
    if (queue_words(0, f, QUEUE, 1) == FIXED_LENGTH) fixed_grants++;
  end
  check(fixed_grants >= (measured_last - first_build + 1) >> FIXED_PERIOD_LOG2, $sformatf(
        "%0d fixed grants of %0d words in frames %0d to %0d",
        fixed_grants,
        FIXED_LENGTH,
        first_build,
        measured_last
        ));
  check_bucket_bound("fixed words within the fixed credit", QUEUE, 1, first_build, measured_last,
                     FIXED_LENGTH, FIXED_RATE);
  check_bucket_bound("dynamic words within the general credit", QUEUE, 0, first_build,
                     measured_last, 0, MAXIMUM - FIXED_RATE);
  // Measure the frames whose bursts have all arrived
  received_last = current_frame - 2;
  env.measure.check_assured(measured_first, received_last);
  expect_outcomes(MEASURED_FRAMES * NUM_CHANNELS);
  expect_strobes();
endtask
