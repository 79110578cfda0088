// All-queues assured-rate test

// Every one of the 1,024 queues is backlogged with an assured rate of 24 words per frame, and its
// maximum rate and burst size equal that rate, so a queue that misses a frame has no credit to
// catch up with. With its ONU's overhead the queues need about 30,000 of the 48,600 words, but
// more grant records than one map holds. Every queue must receive its assured rate over every 8
// frames, 16 frames unless a longer run is asked for with +frames.
task automatic test_assured_all();
  localparam int unsigned ASSURED = 24;
  bit [1:0] channels;
  int unsigned measured_frames;
  int unsigned settle_frames;
  int unsigned queue;
  int unsigned profile;
  int unsigned starved;
  int unsigned first_starved;
  longint unsigned first_build;
  longint unsigned measured_first;
  longint unsigned measured_last;
  longint unsigned received_last;

  if (!$value$plusargs("frames=%d", measured_frames)) measured_frames = 16;
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});

  // Place every ONU within a few words of the equalization target, so its EqD write moves it by
  // less than a guard and blocks no frame of the bring-up
  for (int o = 0; o < NUM_ONUS; o++) begin
    channels = channels_of(o);
    profile  = o % 4;
    add_onu(o, profile, channels, EQD_TARGET - $urandom_range(5, 0), $urandom_range(999_999, 0),
            0);
    for (int k = 0; k < 4; k++) begin
      queue = 4 * o + k;
      add_queue(queue, o, (k % 2 == 0) ? TIER_NON_ASSURED : TIER_BEST_EFFORT, policy_of(
                channels, queue), 1 + $urandom_range(254, 0), 0, ASSURED, ASSURED, ASSURED, 0, 1);
      env.measure.add_assured(queue, ASSURED, env.tables.overhead_shadow(profile));
    end
  end
  env.measure.assured_quiet = 1;

  // Measure once the poll grants of the first frames have brought a report from every queue
  start_building();
  first_build_after_tick(first_build);
  settle_frames = env.tables.map_lead + 4;
  wait_ticks(settle_frames + env.tables.map_lead + measured_frames + 2);
  measured_first = first_build + settle_frames;
  measured_last  = latest_settled();
  info($sformatf("assured_all: measuring frames %0d to %0d", measured_first, measured_last));
  starved = 0;
  first_starved = 0;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    bit granted;
    granted = 0;
    for (longint unsigned f = measured_first; f <= measured_last && !granted; f++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) if (queue_words(c, f, q, 0) > 0) granted = 1;
    end
    if (!granted && starved++ == 0) first_starved = q;
  end
  check(starved == 0, $sformatf(
        "%0d queues granted nothing in frames %0d to %0d, the first is queue %0d",
        starved,
        measured_first,
        measured_last,
        first_starved
        ));

  // Measure the frames whose bursts have all arrived
  received_last = current_frame - 2;
  env.measure.check_assured(measured_first, received_last);
  check(received_last + 1 >= measured_first + measured_frames, $sformatf(
        "assured rate measured over frames %0d to %0d", measured_first, received_last));
  expect_outcomes(measured_frames * NUM_CHANNELS);
  expect_strobes();
endtask
