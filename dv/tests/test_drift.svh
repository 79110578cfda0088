// Drift test

// Random fiber delays and drift with back-to-back bursts at drift margin 1, and an ONU whose
// fixed grant runs over the frame boundary
task automatic test_drift();
  int unsigned crossing;
  int unsigned offset;
  int unsigned updates_for[int unsigned];
  int unsigned eqd_start[NUM_ONUS];
  bit [1:0] channels;
  int unsigned home;
  int unsigned next_entry[TB_CHANNELS];

  setup_profiles();
  reg_write(REG_FILTER_COUNT, 32'd2);
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  next_entry[0] = 0;
  next_entry[1] = 0;

  // Cross a word boundary a few frames after the first bursts
  crossing = env.tables.map_lead + 6;
  for (int o = 0; o < 8; o++) begin
    channels = channels_of(o);
    if (o == 0 || o == 7) begin
      add_onu(o, o % 4, channels, $urandom_range(40_000, 500), 1_000_000 - 1000 * crossing, 1000);
    end else if (o == 1) begin
      add_onu(o, o % 4, channels, $urandom_range(40_000, 500), 1000 * crossing - 500, -1000);
    end else begin
      add_onu(o, o % 4, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0),
              $urandom_range(2000, 0) - 1000);
    end
    eqd_start[o] = env.onus.eqd_initial[0][o];
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels, 2 * o), 32, (o == 7) ? 400 : 300,
              1200, 50, 700, 2000);
    add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels, 2 * o + 1), 8, 0, 1200, 0, 900,
              6000);
  end

  // Fixed grants packed back to back, footprint end against the next footprint start
  offset = 1000;
  for (int o = 0; o < 7; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    add_periodic(home, next_entry[home], PERIODIC_FIXED, 2 * o, o,
                 offset +
                 env.tables.profile_shadow[o%4].guard + env.tables.profile_shadow[o%4].preamble +
                 env.tables.profile_shadow[o%4].delimiter + 1,
                 300);
    next_entry[home]++;
    offset += 1 + env.tables.profile_shadow[o%4].guard + env.tables.profile_shadow[o%4].preamble +
        env.tables.profile_shadow[o%4].delimiter + 300 + 1;
  end

  // ONU 7 holds a fixed grant across the frame boundary
  channels = channels_of(7);
  home = (channels == 2'b10) ? 1 : 0;
  add_periodic(home, next_entry[home], PERIODIC_FIXED, 14, 7, WORDS_PER_FRAME - 200, 400);
  next_entry[home]++;

  // Discovery windows every other frame in the middle of the frame
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd2, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd20_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd1000);

  start_building();
  wait_ticks(env.tables.map_lead + 18);
  check(env.windows_seen > 0, $sformatf("%0d quiet windows checked", env.windows_seen));
  expect_outcomes(18 * NUM_CHANNELS);
  expect_strobes();

  // Each ONU that crossed a word boundary gets an EqD update, the spanning ONU included
  foreach (env.eqd_records[i]) begin
    map_eqd_t record;
    record = map_eqd_t'(env.eqd_records[i]);
    if (record.eqd != eqd_start[record.onu]) begin
      if (!updates_for.exists(record.onu)) updates_for[record.onu] = 0;
      updates_for[record.onu]++;
    end
  end
  for (int o = 0; o < 8; o++) begin
    if (o == 0 || o == 1 || o == 7) begin
      check(updates_for.exists(o), $sformatf("onu %0d got an EqD update after its drift", o));
    end
  end
  info($sformatf("drift: %0d ONUs got EqD updates", updates_for.size()));
endtask
