// Corner-case test

// Deactivate ONU 6 at a swap that lands while the fallback map holding its last grant replays.
// Building is disabled, so the commit swaps at the next tick. The fallback of the frame built
// before it holds about a hundred fixed grants, and the framer takes its last beat shortly before
// that tick, so the grant of ONU 6, the last in start order, replays after the swap.
task automatic corners_deactivate_in_replay();
  localparam int unsigned FILLERS = 96;
  localparam int unsigned FILLER_SPACING = 150;
  localparam int unsigned FILLER_LENGTH = 10;
  localparam int unsigned LAST_OFFSET = 46_000;
  localparam int unsigned RELEASE_BEFORE = 160;
  int unsigned entry;
  int unsigned first_offset;
  onu_entry_t onu;
  longint unsigned frame;

  info("corners: ONU deactivated while the fallback holding its grant replays");

  // Add fixed entries of queue 0 behind the entries of channel 0, then one of queue 12 of ONU 6
  entry = 0;
  first_offset = 0;
  while (entry < PERIODIC_ENTRIES && model.periodic_shadow[0][entry].kind != PERIODIC_UNUSED) begin
    first_offset = int'(model.periodic_shadow[0][entry].offset) + 1000;
    entry++;
  end
  check(entry + FILLERS < PERIODIC_ENTRIES && first_offset + FILLERS * FILLER_SPACING < LAST_OFFSET,
        $sformatf("%0d entries from word %0d fit channel 0", FILLERS + 1, first_offset));
  for (int i = 0; i < FILLERS; i++) begin
    add_periodic(0, entry + i, PERIODIC_FIXED, 0, 0, first_offset + i * FILLER_SPACING,
                 FILLER_LENGTH);
  end
  add_queue(12, 6, TIER_NON_ASSURED, policy_of(channels_of(6), 12), 16, 100, 1200, 300, 800, 3000);
  add_periodic(0, entry + FILLERS, PERIODIC_FIXED, 12, 6, LAST_OFFSET, 100);
  set_enable(0);
  commit(COMMIT_OK, 1);
  set_enable(1);
  wait_ticks(1);

  // Stall the next map of channel 0 past its deadline, so its fallback ends just before the tick
  onu.active   = 0;
  onu.channels = channels_of(6);
  onu.profile  = 2;
  write_onu(6, onu);
  env.sinks[0].ready_mode = READY_STALL;
  env.sinks[0].stall_frame = latest_build() + 1;
  env.sinks[0].stall_before_start = RELEASE_BEFORE;
  env.sinks[0].stall_armed = 1;
  wait_ticks(1);
  frame = latest_build();
  check(frame == env.sinks[0].stall_frame, $sformatf(
        "frame %0d built under the stall, %0d expected", frame, env.sinks[0].stall_frame));

  // Disable building, so the deactivating commit swaps at the next tick
  set_enable(0);
  commit(COMMIT_OK, 1);
  check(env.sinks[0].state(frame).outcome == COMMIT_FALLBACK, $sformatf(
        "channel 0 frame %0d committed as a fallback before the swap", frame));
  env.sinks[0].ready_mode = READY_ALWAYS;
  wait_ticks(env.tables.map_lead + 1);
endtask

// Corner cases of the requirements: an EqD update while that ONU has bursts in flight, an ONU
// deactivated with grants already issued, and a table swap on the frame of a missed deadline
task automatic test_corners();
  int unsigned eqd_before;
  bit eqd_seen;
  bit [31:0] misses;
  bit [31:0] unknown_before;
  bit [31:0] unknown_after;
  int unsigned swap_frame;
  longint unsigned stall_frame;
  profile_entry_t profile;
  onu_entry_t entry;
  map_eqd_t record;
  bit [31:0] misses_before[2];
  bit [31:0] misses_after[2];
  bit [31:0] unexpected_before;
  bit [31:0] unexpected_after;
  bit [31:0] arrivals_before;
  bit [31:0] arrivals_after;
  bit [7:0] types[$];
  bit [15:0] ids[$];

  setup_basic();
  reg_write(REG_FILTER_COUNT, 32'd15);
  reg_write(REG_MAP_DEADLINE, 32'd30_000);
  start_building();
  wait_ticks(env.tables.map_lead + 3);

  info("corners: EqD update while the ONU has bursts in flight");
  // Lengthen the fiber by one word, let the receiver track it, then correct the EqD while
  // the maps already issued still carry bursts at the old EqD
  eqd_before = env.onus.eqd_at(0, 0, '1);
  env.onus.delay_base[0] += MICROWORDS;
  wait_ticks(env.tables.map_lead + 3);
  write_eqd(0, 0, eqd_before - 1);
  wait_ticks(env.tables.map_lead + 3);
  eqd_seen = 0;
  foreach (env.eqd_records[i]) begin
    record = map_eqd_t'(env.eqd_records[i]);
    if (record.onu == 0 && record.eqd == eqd_before - 1) eqd_seen = 1;
  end
  check(eqd_seen, "EqD update of onu 0 sent in a map");
  check(env.onus.eqd_at(0, 0, '1) == eqd_before - 1, "onu 0 applies its new EqD");

  info("corners: ONU deactivated with grants already issued");
  reg_read(16'(TABLE_REPORT_COUNTERS + 4), unknown_before);

  // The ONU falls silent first, so the maps already issued hold bursts it will miss
  env.onus.silent[4] = 1;
  wait_ticks(2);
  entry.active   = 0;
  entry.channels = channels_of(4);
  entry.profile  = 0;
  write_onu(4, entry);
  commit(COMMIT_OK, 1);
  swap_frame = model.commit_frame();
  wait_ticks(env.tables.map_lead + 4);
  check(env.last_grant_frame.exists(4) && env.last_grant_frame[4] < swap_frame, $sformatf(
        "onu 4 granted up to frame %0d, deactivated from frame %0d",
        env.last_grant_frame[4],
        swap_frame
        ));
  check(env.onus.missing_bursts[4] > 0, "onu 4 had bursts issued before it was deactivated");
  reg_read(16'(TABLE_ONU_STATS + 4 * 4), misses);
  check(misses[15:0] + misses[31:16] == env.onus.missing_bursts[4], $sformatf(
        "onu 4 missing bursts %0d while active and %0d deactivated, %0d went silent",
        misses[15:0],
        misses[31:16],
        env.onus.missing_bursts[4]
        ));
  reg_read(16'(TABLE_REPORT_COUNTERS + 4), unknown_after);
  check(unknown_after > unknown_before, "records of the deactivated ONU dropped as unknown");

  info("corners: table swap on the frame whose map misses its deadline");
  profile = env.tables.profile_shadow[2];
  profile.rx_reset_offset = 17;
  profile.agc_reset_offset = 13;
  profile.cdr_lock_offset = 5;
  write_profile(2, profile);
  if (NUM_CHANNELS == 1) begin
    add_periodic(0, 4, PERIODIC_FIXED, 10, 5, 30_000, 150);
  end else begin
    add_periodic(1, 1, PERIODIC_FIXED, 10, 5, 30_000, 150);
  end
  add_queue(10, 5, TIER_NON_ASSURED, policy_of(channels_of(5), 10), 16, 150, 1200, 300, 800, 3000);
  commit();
  stall_frame = model.commit_frame();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode   = READY_STALL;
    env.sinks[c].stall_frame  = stall_frame;
    env.sinks[c].stall_cycles = 45_000;
    env.sinks[c].stall_armed  = 1;
  end
  wait_commit_done();
  check(latest_build() == stall_frame, $sformatf(
        "frame %0d built at the swap, %0d expected", latest_build(), stall_frame));
  wait_ticks(2);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(env.sinks[c].state(stall_frame).outcome == COMMIT_FALLBACK, $sformatf(
          "channel %0d frame %0d, built at the swap, committed as a fallback", c, stall_frame));
  end
  wait_ticks(env.tables.map_lead + 2);

  info("corners: missed, runt and late bursts");
  for (int c = 0; c < NUM_CHANNELS; c++) env.sinks[c].ready_mode = READY_ALWAYS;
  reg_read(16'(TABLE_ONU_STATS + 6 * 4), misses_before[0]);
  reg_read(16'(TABLE_ONU_STATS + 0 * 4), misses_before[1]);
  read_unexpected(0, unexpected_before);
  reg_read(16'(TABLE_REPORT_COUNTERS + 5 * 4), arrivals_before);
  drain_events(types, ids);
  env.onus.miss_count[6] = 1;
  env.onus.runt_count[2] = 1;
  env.onus.late_count[1] = 1;
  env.onus.late_words[1] = 1;
  env.onus.late_count[0] = 1;
  env.onus.late_words[0] = 5;
  wait_ticks(env.tables.map_lead + 3);
  check(
      env.onus.miss_count[6] == 0 && env.onus.runt_count[2] == 0 &&
        env.onus.late_count[1] == 0 && env.onus.late_count[0] == 0,
      "every fault was injected");
  reg_read(16'(TABLE_ONU_STATS + 6 * 4), misses_after[0]);
  reg_read(16'(TABLE_ONU_STATS + 0 * 4), misses_after[1]);
  check(misses_after[0][15:0] == misses_before[0][15:0] + 1, $sformatf(
        "onu 6 missing bursts went from %0d to %0d after one missed burst",
        misses_before[0][15:0],
        misses_after[0][15:0]
        ));
  check(misses_after[1][15:0] == misses_before[1][15:0] + 1, $sformatf(
        "onu 0 missing bursts went from %0d to %0d after one burst 5 words late",
        misses_before[1][15:0],
        misses_after[1][15:0]
        ));
  read_unexpected(0, unexpected_after);
  check(unexpected_after == unexpected_before + 1, $sformatf(
        "unexpected delimiters went from %0d to %0d after one burst 5 words late",
        unexpected_before,
        unexpected_after
        ));
  reg_read(16'(TABLE_REPORT_COUNTERS + 5 * 4), arrivals_after);
  check(arrivals_after > arrivals_before, "arrival records accepted");
  drain_events(types, ids);
  check(count_events(types, ids, EVT_MISSING_BURST, 6) == 1, "EVT_MISSING_BURST for onu 6");
  check(count_events(types, ids, EVT_MISSING_BURST, 0) == 1, "EVT_MISSING_BURST for onu 0");
  check(count_events(types, ids, EVT_UNEXPECTED_DELIM, 0) == 1,
        "EVT_UNEXPECTED_DELIM on channel 0");
  u_host.read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_MISSING_BURST), 32'(1 << IRQ_MISSING_BURST));

  corners_deactivate_in_replay();
  expect_outcomes(10 * NUM_CHANNELS, NUM_CHANNELS + 1, 0);
  expect_strobes();
endtask
