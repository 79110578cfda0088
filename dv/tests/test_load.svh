// Load test

// Every ONU and queue in use with full backlog, mixed tiers and weights, for 16 frames. With
// +frame_start the first fixed entry of each channel starts at word 0 of even frames and the
// discovery windows at word 0, so the build limit of a frame before an even frame or a window
// comes from the first item of the next frame.
task automatic test_load();
  int unsigned next_entry[TB_CHANNELS];
  int unsigned fixed_onus;
  bit [1:0] channels;
  int unsigned home;
  int unsigned queue;
  bit frame_start;
  tier_e tier;

  frame_start = $test$plusargs("frame_start");
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});
  next_entry[0] = 0;
  next_entry[1] = 0;
  fixed_onus = 24;
  for (int o = 0; o < NUM_ONUS; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    add_random_onu(o, $urandom_range(3, 0), channels);
    for (int k = 0; k < 4; k++) begin
      queue = 4 * o + k;
      tier  = (k < 2) ? TIER_NON_ASSURED : TIER_BEST_EFFORT;

      // Rotate the assured queue within each ONU, so the assured words spread over the phases
      // of the service interval, which follow the queue index
      if (k == o % 4 && o < fixed_onus) begin
        add_queue(queue, o, tier, policy_of(channels, queue), 1 + $urandom_range(254, 0), 120, 1024,
                  20, 400, 0, 1);
      end else if (k == o % 4) begin
        add_queue(queue, o, tier, policy_of(channels, queue), 1 + $urandom_range(254, 0), 0, 1024,
                  30, 400, 0, 1);
      end else begin
        add_queue(queue, o, tier, policy_of(channels, queue), 1 + $urandom_range(254, 0), 0, 1024,
                  0, 50 + $urandom_range(350, 0), 0, 1);
      end
    end
  end

  // Fixed entries, one per ONU of the first group, spread over each home channel
  for (int o = 0; o < fixed_onus; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    if (frame_start && next_entry[home] == 0) begin
      add_periodic(home, next_entry[home], PERIODIC_FIXED, 4 * o + o % 4, o, 0, 120, 1, 0);
    end else begin
      add_periodic(home, next_entry[home], PERIODIC_FIXED, 4 * o + o % 4, o, 1000 + 1900 * o, 120);
    end
    next_entry[home]++;
  end

  // Discovery windows every fifth frame, clear of the fixed entries unless they open at word 0.
  // The single build serves its 1,024 queues every fourth frame, and the capacity check then
  // refuses a shorter period.
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd5, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, frame_start ? 32'd0 : 32'd46_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd1500);
  if (frame_start) info("load: fixed entries and discovery windows at the start of the frame");

  start_building();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode = READY_RANDOM;
    env.sinks[c].ready_percent = 90;
  end
  wait_ticks(env.tables.map_lead + 16);
  expect_outcomes(16 * NUM_CHANNELS);
  expect_strobes();
  check(env.dynamic_grants.size() > 256, $sformatf(
        "%0d queues got dynamic grants", env.dynamic_grants.size()));
  check(env.windows_seen > 0, $sformatf("%0d quiet windows checked", env.windows_seen));
endtask
