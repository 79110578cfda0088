// Commit at frame E tests

localparam int unsigned COMMIT_REGION_OFFSET = 4000;
localparam int unsigned COMMIT_MOVED_OFFSET = 8000;
localparam int unsigned COMMIT_REGION_LENGTH = 800;
localparam int unsigned COMMIT_WINDOW_OFFSET = 20_000;
localparam int unsigned COMMIT_FIXED_OFFSET = 35_000;

// Wait for a tick after which a commit requested now takes an effective frame of the given parity
task automatic commit_wait_parity(int unsigned parity);
  for (int i = 0; i < 3; i++) begin
    wait_ticks(1);
    wait_word(1000);
    if ((model.next_frame() + COMMIT_AHEAD) % 2 == parity) return;
  end
  check(0, $sformatf("no tick gave an effective frame of parity %0d", parity));
endtask

// Run frames with the window checks on arrivals until the receiver has passed a frame
task automatic commit_run_past(longint unsigned frame);
  for (int i = 0; i < 3 * COMMIT_AHEAD && current_frame <= frame; i++) window_run(1);
  check(current_frame > frame, $sformatf("receiver frame %0d passed frame %0d", current_frame, frame
        ));
endtask

// Count the fixed and fronthaul records of a queue at a start word in the map the framer took
function automatic int unsigned commit_grants_at(int unsigned channel, longint unsigned frame,
                                                 int unsigned queue, int unsigned start_word);
  bit [63:0] records[$];
  map_grant_t grant;
  int unsigned count;
  count = 0;
  void'(settled_records(channel, frame, records));
  foreach (records[i]) begin
    if (records[i][63:60] != MAP_GRANT) continue;
    grant = map_grant_t'(records[i]);
    if (!grant.flags.fixed && !grant.flags.fronthaul) continue;
    if (grant.queue == queue && grant.start_word == start_word) count++;
  end
  return count;
endfunction

// Count the actual arrivals of a frame that the receiver checked for overlap
function automatic int unsigned commit_arrivals(int unsigned channel, longint unsigned frame);
  int unsigned count;
  count = 0;
  foreach (env.receivers[channel].actual_spans[i]) begin
    if (env.receivers[channel].actual_spans[i].frame == frame) count++;
  end
  return count;
endfunction

// Send requests of one queue with a far deadline and return their verdicts
task automatic commit_book(int unsigned queue, int unsigned count, int unsigned words,
                           output verdict_rec_t verdicts[$]);
  verdict_rec_t verdict;
  longint unsigned latency;
  verdicts = {};
  u_du.wait_safe();
  for (int i = 0; i < count; i++) coop_post(queue, words, longint'(BOOKING_HORIZON + 2) * FRAME_NS);
  for (int i = 0; i < count; i++) begin
    u_du.wait_verdict(verdict, latency);
    verdicts.push_back(verdict);
  end
  u_du.wait_all_verdicts();
endtask

// Full frame number of a verdict's 16-bit frame
function automatic longint unsigned commit_verdict_frame(verdict_rec_t verdict);
  return elw_tb_coop::full_frame(int'(verdict.frame));
endfunction

// Population of the commit tests: the window population, region q100 on every channel and a
// fixed entry on channel 0
task automatic commit_population();
  window_population();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_periodic(c, 0, PERIODIC_FRONTHAUL, 100, 19, COMMIT_REGION_OFFSET, COMMIT_REGION_LENGTH);
  end
  add_periodic(0, 1, PERIODIC_FIXED, 0, 0, COMMIT_FIXED_OFFSET, 200);
endtask

// A commit adds region q101 in every other frame under the discovery windows due from E on, which
// are planned on the new table and deferred one frame around it. A second commit then moves the
// booked region q100.
task automatic test_commit_region();
  localparam int unsigned NEW_REGION_OFFSET = COMMIT_WINDOW_OFFSET + 500;
  longint unsigned effective;
  longint unsigned due_frame;
  longint unsigned window_frame;
  longint unsigned frame;
  int unsigned deferred_before[TB_CHANNELS];
  int unsigned admitted_before;
  int unsigned blocked_before;
  int unsigned old_offset_seen;
  int unsigned new_offset_seen;
  int unsigned parity;
  verdict_rec_t verdicts[$];
  int unsigned both_regions[$];

  both_regions = {100, 101};
  commit_population();
  reg_write(REG_DISCOVERY, {13'd0, 3'd2, 8'd4, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, COMMIT_WINDOW_OFFSET);
  reg_write(REG_DISCOVERY_LENGTH, 3000);
  start_building();
  coop_load_time();
  window_run(4);

  // Add ONU 23 with region q101 inside the discovery windows, in the frames of their cadence
  info("commit_region: region q101 added in the frames of the discovery cadence");
  parity = model.discovery_next[0] % 2;
  add_onu(23, 3, channels_of(23), $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
  coop_add_queue(101, 23, 4000, 32_000);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(model.discovery_next[c] % 2 == parity, $sformatf(
          "channel %0d discovery cadence on frames of parity %0d", c, parity));
    add_periodic(c, 1, PERIODIC_FRONTHAUL, 101, 23, NEW_REGION_OFFSET, 600, 1, parity);
    deferred_before[c] = model.deferred_count[c];
  end
  add_periodic(0, 2, PERIODIC_FIXED, 0, 0, COMMIT_FIXED_OFFSET, 200);
  commit();
  effective = model.commit_frame();

  // Expect the first window due at or after E deferred by one frame on every channel
  due_frame = model.discovery_next[0];
  while (due_frame < effective) due_frame += 4;
  for (int f = 0; f < 3; f++) begin
    coop_random_requests(window_queues, 6, 20, 200);
    window_run(1);
  end
  wait_commit_done();
  window_run_until(due_frame - BOOKING_HORIZON + 1);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    window_frame = window_planned_frame(c, effective);
    check(window_frame == due_frame + 1, $sformatf(
          "channel %0d window due in frame %0d, from E = %0d on, planned into frame %0d",
          c,
          due_frame,
          effective,
          window_frame
          ));
    check(model.deferred_count[c] == deferred_before[c] + 1, $sformatf(
          "model deferred %0d windows of channel %0d around q101",
          model.deferred_count[c] - deferred_before[c],
          c
          ));
  end

  // Book the occurrence of q101 that the window left free, and q101 is never suspended
  admitted_before = env.coop.admitted;
  blocked_before = env.coop.rejected[REASON_BLOCKED];
  window_requests_for(101, due_frame, NEW_REGION_OFFSET, 3);
  check(env.coop.admitted == admitted_before + 3 && env.coop.rejected[REASON_BLOCKED] ==
        blocked_before, $sformatf(
        "%0d of 3 requests for q101 in frame %0d admitted beside the deferred window",
        env.coop.admitted - admitted_before,
        due_frame
        ));
  coop_random_requests(both_regions, 8, 20, 200);
  window_run_until(due_frame + 2);
  check(model.event_count(EVT_ITEM_SUSPENDED, 101) == 0, $sformatf(
        "model suspended %0d occurrences of q101", model.event_count(EVT_ITEM_SUSPENDED, 101)));

  // Move the booked region q100 and book it on both sides of E
  info("commit_region: booked region q100 moved");
  coop_random_requests(window_queues, 12, 20, 100);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_periodic(c, 0, PERIODIC_FRONTHAUL, 100, 19, COMMIT_MOVED_OFFSET, COMMIT_REGION_LENGTH);
  end
  commit();
  effective = model.commit_frame();
  old_offset_seen = 0;
  new_offset_seen = 0;
  for (int f = 0; f < COMMIT_AHEAD + 2 && model.commit_pending(); f++) begin
    commit_book(100, 4, 60, verdicts);
    foreach (verdicts[i]) begin
      if (!verdicts[i].admit) continue;
      frame = commit_verdict_frame(verdicts[i]);
      check(
          frame < effective && verdicts[i].start_word >= COMMIT_REGION_OFFSET &&
                verdicts[i].start_word < COMMIT_REGION_OFFSET + COMMIT_REGION_LENGTH,
          $sformatf(
          "booking before the swap in frame %0d at word %0d, E is %0d",
          frame,
          verdicts[i].start_word,
          effective
          ));
      old_offset_seen++;
    end
    window_run(1);
  end
  check(!model.commit_pending(), "moving commit swapped");
  for (int f = 0; f < 3; f++) begin
    commit_book(100, 4, 60, verdicts);
    foreach (verdicts[i]) begin
      if (!verdicts[i].admit) continue;
      frame = commit_verdict_frame(verdicts[i]);
      check(frame >= effective && verdicts[i].start_word >= COMMIT_MOVED_OFFSET, $sformatf(
            "booking after the swap in frame %0d at word %0d, E is %0d",
            frame,
            verdicts[i].start_word,
            effective
            ));
      new_offset_seen++;
    end
    window_run(1);
  end
  check(old_offset_seen > 0 && new_offset_seen > 0, $sformatf(
        "%0d bookings at the old offset before E, %0d at the new offset after the swap",
        old_offset_seen,
        new_offset_seen
        ));

  commit_run_past(effective + 1);
  coop_drain();
  window_run(env.tables.map_lead + 2);
  check(commit_grants_at(0, effective - 1, 100, COMMIT_REGION_OFFSET) + commit_grants_at(
        0, effective, 100, COMMIT_MOVED_OFFSET) > 0,
        "q100 sent at the old offset before E or at the new offset in E");
  check(commit_grants_at(0, effective, 100, COMMIT_REGION_OFFSET) == 0,
        "no q100 grant at the old offset in E");
  window_expect_model();
  expect_strobes();
  coop_expect_targets(4);
endtask

// A fixed entry crossing into E, and one ending just before E, against new entries at the start
// of E. Entry X crosses in even frames and entry X2 ends 39 words before the boundary in odd ones.
task automatic test_commit_crossing();
  localparam int unsigned CROSSING_OFFSET = 48_300;
  localparam int unsigned LATE_OFFSET = 48_500;
  longint unsigned effective;
  bit [7:0] types[$];
  bit [15:0] ids[$];

  window_population();
  add_periodic(0, 0, PERIODIC_FRONTHAUL, 100, 19, COMMIT_WINDOW_OFFSET, COMMIT_REGION_LENGTH);
  add_periodic(0, 1, PERIODIC_FIXED, 0, 0, CROSSING_OFFSET, 500, 1, 0);
  add_periodic(0, 2, PERIODIC_FIXED, 0, 0, LATE_OFFSET, 60, 1, 1);
  start_building();
  coop_load_time();
  for (int f = 0; f < 3; f++) begin
    coop_random_requests(window_queues, 6, 20, 200);
    window_run(1);
  end
  drain_events(types, ids);

  // Refuse a head at word 100 behind the carried tail of X
  info("commit_crossing: entry at word 100 of E behind the tail of X");
  commit_wait_parity(1);
  add_periodic(0, 0, PERIODIC_FIXED, 0, 0, 100, 200);
  add_periodic(0, 1, PERIODIC_FRONTHAUL, 100, 19, COMMIT_WINDOW_OFFSET, COMMIT_REGION_LENGTH);
  add_periodic(0, 2, PERIODIC_UNUSED, 0, 0, 0, 0);
  check(!model.carried_tail_ok(model.next_frame() + COMMIT_AHEAD), "model refuses the head");
  commit(COMMIT_CARRIED_TAIL);

  // Refuse a head whose footprint reaches back over X2
  info("commit_crossing: entry whose footprint reaches back over X2");
  commit_wait_parity(0);
  add_periodic(0, 0, PERIODIC_FIXED, 6, 3, 10, 100);
  check(!model.carried_tail_ok(model.next_frame() + COMMIT_AHEAD), "model refuses the head");
  commit(COMMIT_CARRIED_TAIL);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_COMMIT_REFUSED, COMMIT_CARRIED_TAIL) == 2,
        "EVT_COMMIT_REFUSED raised twice with CARRIED_TAIL");

  // Take a head at word 1,000, clear of the tail of X
  info("commit_crossing: entry at word 1,000 of E clear of the tail of X");
  commit_wait_parity(1);
  add_periodic(0, 0, PERIODIC_FIXED, 0, 0, 1000, 200);
  check(model.carried_tail_ok(model.next_frame() + COMMIT_AHEAD), "model accepts the head");
  commit();
  effective = model.commit_frame();
  for (int f = 0; f < COMMIT_AHEAD + 2 && model.commit_pending(); f++) begin
    coop_random_requests(window_queues, 4, 20, 200);
    window_run(1);
  end

  // Count once the framer has taken the map of E, while the spans of E - 1 are still kept
  for (int f = 0; f < 3 * COMMIT_AHEAD && commit_arrivals(0, effective) == 0; f++) window_run(1);
  check(commit_arrivals(0, effective - 1) > 0 && commit_arrivals(0, effective) > 0, $sformatf(
        "%0d arrivals of frame %0d and %0d of frame %0d checked for overlap",
        commit_arrivals(
            0, effective - 1
        ),
        effective - 1,
        commit_arrivals(
            0, effective
        ),
        effective
        ));
  window_run(env.tables.map_lead + 2);

  // Check X before E and the new head from E on, in the maps the framer took
  check(commit_grants_at(0, effective - 1, 0, CROSSING_OFFSET) == 1, $sformatf(
        "X sent in frame %0d", effective - 1));
  check(commit_grants_at(0, effective - 1, 0, 1000) == 0, $sformatf(
        "no head at word 1,000 in frame %0d", effective - 1));
  check(commit_grants_at(0, effective, 0, 1000) == 1, $sformatf(
        "head at word 1,000 in frame %0d", effective));
  check(commit_grants_at(0, effective + 1, 0, CROSSING_OFFSET) == 0, $sformatf(
        "no X in frame %0d", effective + 1));
  coop_drain();
  expect_strobes();
  coop_expect_targets(4);
endtask

// A profile commit raises the preamble of a booked region's profile until its footprint meets
// the discovery windows, then a combined commit lowers the rates and fixed length of q0
task automatic test_commit_profile();
  localparam int unsigned WINDOW_LENGTH = 930;
  localparam int unsigned RAISED_PREAMBLE = 60;
  localparam int unsigned LOWER_FIXED = 100;
  localparam int unsigned LOWER_ASSURED = 200;
  localparam int unsigned LOWER_MAX = 500;
  localparam int unsigned BURST = 1200;
  profile_entry_t profile;
  longint unsigned effective;
  longint unsigned last;
  int unsigned head;

  // Discovery windows end five words before the footprint head of region q100
  commit_population();
  head = env.tables.overhead_shadow(3) - env.tables.drift_margin_written;
  reg_write(REG_DISCOVERY, {13'd0, 3'd2, 8'd3, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, COMMIT_REGION_OFFSET - head - 5 - WINDOW_LENGTH);
  reg_write(REG_DISCOVERY_LENGTH, WINDOW_LENGTH);
  env.onus.rate[0] = 8000;
  start_building();
  coop_load_time();
  for (int f = 0; f < 3; f++) begin
    coop_random_requests(window_queues, 8, 20, 200);
    window_run(1);
  end

  // Raise the preamble of profile 3 while bookings are open
  info("commit_profile: preamble of profile 3 raised under open bookings");
  profile = env.tables.profile_shadow[3];
  profile.preamble = RAISED_PREAMBLE;
  write_profile(3, profile);
  commit();
  effective = model.commit_frame();
  for (int f = 0; f < COMMIT_AHEAD + 2 && model.commit_pending(); f++) begin
    coop_random_requests(window_queues, 6, 20, 200);
    window_run(1);
  end
  check(!model.commit_pending(), "profile commit swapped");
  for (int f = 0; f < 6; f++) begin
    coop_random_requests(window_queues, 6, 20, 200);
    window_run(1);
  end
  check(model.event_count(EVT_ITEM_SUSPENDED, 100) > 0 || env.coop.rejected[REASON_BLOCKED] > 0,
        $sformatf(
        "raised footprints meet the windows: %0d suspensions, %0d blocked requests",
        model.event_count(
            EVT_ITEM_SUSPENDED, 100
        ),
        env.coop.rejected[REASON_BLOCKED]
        ));
  check(model.queue_deadline_misses(100) == 0, $sformatf(
        "model missed %0d bookings of q100", model.queue_deadline_misses(100)));

  // Lower fixed and maximum rate of q0 with its fixed entry in one commit
  info("commit_profile: rates and fixed length of q0 lowered in one commit");
  add_queue(0, 0, TIER_NON_ASSURED, policy_of(channels_of(0), 0), 16, LOWER_FIXED, BURST,
            LOWER_ASSURED, LOWER_MAX, 8000);
  add_periodic(0, 1, PERIODIC_FIXED, 0, 0, COMMIT_FIXED_OFFSET, LOWER_FIXED);
  commit(COMMIT_OK, 1);
  effective = model.commit_frame();
  for (int f = 0; f < 10; f++) begin
    coop_random_requests(window_queues, 4, 20, 200);
    window_run(1);
  end
  window_run(env.tables.map_lead + 2);
  last = latest_settled();
  check(last >= effective + 8, $sformatf("maps settled up to frame %0d, E is %0d", last, effective
        ));
  check_bucket_bound("q0 fixed words within the lowered fixed credit", 0, 1, effective, last, BURST,
                     LOWER_FIXED);
  check_bucket_bound("q0 dynamic words within the lowered general credit", 0, 0, effective, last, 0,
                     LOWER_MAX - LOWER_FIXED);
  check(commit_grants_at(0, effective, 0, COMMIT_FIXED_OFFSET) == 1, $sformatf(
        "q0 fixed grant in frame %0d", effective));

  coop_drain();
  window_expect_model();
  expect_strobes();
  coop_expect_targets(4);
endtask
