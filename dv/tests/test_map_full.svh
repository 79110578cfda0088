// Full-map test

// Thirty-two ONUs of 32 backlogged queues fill every map with grant records. In odd frames a fixed
// entry in the middle of the frame leaves two gaps, and a map reaches MAX_GRANTS grant records
// only when the slot budget keeps no split slot for the last gap. In every fourth frame a
// fronthaul entry at word 0 that nobody books holds a slot, so its map stops one record short.
// Every map must equal the model's, none may exceed MAX_GRANTS records, and each channel must
// send maps of exactly MAX_GRANTS and of MAX_GRANTS - 1.
task automatic test_map_full();
  localparam int unsigned MEASURED_FRAMES = 8;
  localparam int unsigned ONUS = 32;
  localparam int unsigned QUEUES_PER_ONU = NUM_QUEUES / ONUS;
  localparam int unsigned FIXED_OFFSET = 24_000;
  localparam int unsigned FIXED_LENGTH = 100;
  localparam int unsigned FRONTHAUL_LENGTH = 200;
  bit [1:0] channels;
  int unsigned queue;
  int unsigned records;
  int unsigned full_maps[TB_CHANNELS];
  int unsigned short_maps[TB_CHANNELS];
  int unsigned split_frames[TB_CHANNELS];
  int unsigned most;
  longint unsigned first_build;
  longint unsigned first;
  longint unsigned last;

  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});

  // Place every ONU within a few words of the equalization target, so its EqD write blocks no
  // frame, and give each channel 512 queues in the dual build
  for (int o = 0; o < ONUS; o++) begin
    channels = (NUM_CHANNELS == 1 || o % 2 == 0) ? 2'b01 : 2'b10;
    add_onu(o, o % 4, channels, EQD_TARGET - $urandom_range(5, 0), $urandom_range(999_999, 0), 0);
    for (int k = 0; k < QUEUES_PER_ONU; k++) begin
      queue = QUEUES_PER_ONU * o + k;
      add_queue(queue, o, (k % 2 == 0) ? TIER_NON_ASSURED : TIER_BEST_EFFORT, policy_of(
                channels, queue), 1, (k == 0 && o < NUM_CHANNELS) ? FIXED_LENGTH / 2 : 0, 512, 4,
                64, 0, 1);
    end
  end

  // Fronthaul entry of the last queue of ONU c in every fourth frame, and fixed entry of its first
  // queue in odd frames, on channel c
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    queue = QUEUES_PER_ONU * c + QUEUES_PER_ONU - 1;
    add_queue(queue, c, TIER_FRONTHAUL, policy_of(2'(1 << c), queue), 1, 0, 512, 0, 64, 0);
    add_periodic(c, 0, PERIODIC_FRONTHAUL, queue, c, 0, FRONTHAUL_LENGTH, 2, 0);
    add_periodic(c, 1, PERIODIC_FIXED, QUEUES_PER_ONU * c, c, FIXED_OFFSET, FIXED_LENGTH, 1, 1);
    full_maps[c] = 0;
    short_maps[c] = 0;
    split_frames[c] = 0;
  end

  start_building();
  first_build_after_tick(first_build);
  wait_ticks(2 * env.tables.map_lead + MEASURED_FRAMES + 6);

  // Count grant records once every queue has reported, because before that only polls are granted
  info("map_full: grant records of every map");
  first = first_build + env.tables.map_lead + 4;
  last = latest_settled();
  most = 0;
  for (longint unsigned f = first; f <= last; f++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      records = grant_records(c, f);
      if (records > most) most = records;
      if (records == MAX_GRANTS) full_maps[c]++;
      if (records == MAX_GRANTS && f % 2 == 1) split_frames[c]++;
      if (records == MAX_GRANTS - 1 && f % 4 == 0) short_maps[c]++;
      info($sformatf(
           "map_full: channel %0d frame %0d holds %0d grant records in %0d gaps%s",
           c,
           f,
           records,
           (f % 2 == 1) ? 2 : 1,
           (f % 4 == 0) ? " beside a fronthaul entry" : ""
           ));
    end
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(full_maps[c] >= 2, $sformatf(
          "channel %0d: %0d maps of frames %0d to %0d with exactly %0d grant records, %0d of them with two gaps",
          c,
          full_maps[c],
          first,
          last,
          MAX_GRANTS,
          split_frames[c]
          ));
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(short_maps[c] >= 1, $sformatf(
          "channel %0d: %0d maps beside an unbooked fronthaul entry with exactly %0d grant records",
          c,
          short_maps[c],
          MAX_GRANTS - 1
          ));
  end
  check(most <= MAX_GRANTS, $sformatf("largest map holds %0d grant records", most));
  check(env.maps_compared >= MEASURED_FRAMES * NUM_CHANNELS, $sformatf(
        "%0d maps compared with the model", env.maps_compared));
  expect_outcomes(MEASURED_FRAMES * NUM_CHANNELS);
  expect_strobes();
endtask
