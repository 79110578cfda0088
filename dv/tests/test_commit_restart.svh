// Commit and EqD tests across a restart of the frame count or the timeline

localparam int unsigned EARLY_REGION_OFFSET = 2000;
localparam int unsigned EQD_FIRST_ONU = 40;
localparam int unsigned EQD_PER_CHANNEL = MAX_EQD_PER_FRAME;

// An accepted commit swapped by a tick without a build, long before E, with the count then
// restarted below E. Every frame built or booked after the swap follows the new entry indices.
task automatic test_commit_early_swap();
  longint unsigned effective;
  longint unsigned frame;
  longint unsigned booked_frame;
  int unsigned admitted[2];
  verdict_rec_t verdicts[$];
  int unsigned queues[$];

  commit_population();
  start_building();
  coop_load_time();
  window_run(3);

  // Insert region q101 ahead of q100 and move q100, so both change their entry index
  info("commit_early_swap: region q101 inserted at index 0 and region q100 moved to index 1");
  add_onu(23, 3, channels_of(23), $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
  coop_add_queue(101, 23, 4000, 32_000);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_periodic(c, 0, PERIODIC_FRONTHAUL, 101, 23, EARLY_REGION_OFFSET, 600);
    add_periodic(c, 1, PERIODIC_FRONTHAUL, 100, 19, COMMIT_MOVED_OFFSET, COMMIT_REGION_LENGTH);
  end
  add_periodic(0, 2, PERIODIC_FIXED, 0, 0, COMMIT_FIXED_OFFSET, 200);
  commit();
  effective = model.commit_frame();

  // Skip one tick, which swaps the accepted commit, then restart the count
  info("commit_early_swap: building disabled for one tick and enabled again");
  set_enable(0);
  wait_ticks(1);
  check(!model.commit_pending(), "accepted commit swapped at the tick without a build");
  check_commit_registers("commit swapped before E");
  set_enable(1);
  window_run(1);
  check(model.last_built_frame() + BOOKING_HORIZON < effective + env.tables.map_lead, $sformatf(
        "count restarted at frame %0d, E is %0d", model.last_built_frame(), effective));

  // Book both regions in frames before E and expect the new offsets
  admitted = '{0, 0};
  queues = {100, 101};
  for (int f = 0; f < 3; f++) begin
    foreach (queues[k]) begin
      commit_book(queues[k], 3, 40, verdicts);
      foreach (verdicts[i]) begin
        if (!verdicts[i].admit) continue;
        frame = commit_verdict_frame(verdicts[i]);
        check(frame < effective && verdicts[i].start_word >= ((k == 0) ? COMMIT_MOVED_OFFSET :
              EARLY_REGION_OFFSET), $sformatf(
              "q%0d booked in frame %0d at word %0d, E is %0d",
              queues[k],
              frame,
              verdicts[i].start_word,
              effective
              ));
        if (k == 0) booked_frame = frame;
        admitted[k]++;
      end
    end
    window_run(1);
  end
  check(admitted[0] > 0 && admitted[1] > 0, $sformatf(
        "%0d bookings of q100 and %0d of q101 before E", admitted[0], admitted[1]));

  // Expect the bookings in the maps at the new offsets
  coop_drain();
  window_run(env.tables.map_lead + 2);
  check(commit_grants_at(0, booked_frame, 100, COMMIT_MOVED_OFFSET) == 1, $sformatf(
        "q100 sent at word %0d in frame %0d", COMMIT_MOVED_OFFSET, booked_frame));
  check(commit_grants_at(0, booked_frame, 100, COMMIT_REGION_OFFSET) == 0, $sformatf(
        "no q100 grant at the old offset in frame %0d", booked_frame));
  expect_strobes();
  coop_expect_targets(6);
endtask

// Read one EqD table entry
task automatic commit_read_eqd(int unsigned channel, int unsigned onu, output bit [31:0] data);
  reg_read(16'(TABLE_EQD + channel * CHANNEL_STRIDE + onu * 4), data);
endtask

// Beats of the normal map of a frame that the framer has not taken yet on the slowest channel
function automatic int commit_beats_left(longint unsigned frame);
  map_header_t header;
  int left;
  int most;
  most = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (!env.sinks[c].frames.exists(frame) || env.sinks[c].frames[frame].normal.size() == 0) begin
      return MAX_GRANTS + MAX_EQD_PER_FRAME + 1;
    end
    header = map_header_t'(env.sinks[c].frames[frame].normal[0]);
    left = int'(header.count) + 1 - env.sinks[c].frames[frame].normal.size();
    if (left > most) most = left;
  end
  return most;
endfunction

// A word reset around the last beat of a map with a full list of EqD updates on every channel.
// A negative offset drops the reset pin while the slowest map still has that many beats to go,
// a positive one that many core cycles after every map is taken. A map whose last beat is taken
// has committed, so every update of it is written and raises its event.
task automatic test_commit_eqd_restart();
  int offsets[$];
  int unsigned onu;
  int unsigned written[2][NUM_ONUS];
  int unsigned events_seen;
  longint unsigned frame;
  bit [31:0] data;
  int waited;

  offsets = {-3, -1, 2, 16};
  setup_basic();

  // ONUs without traffic, a full list of them on each channel, whose EqD only the host moves
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int k = 0; k < EQD_PER_CHANNEL; k++) begin
      add_random_onu(EQD_FIRST_ONU + EQD_PER_CHANNEL * c + k, 0, 2'(1 << c));
    end
  end
  start_building();
  start_host_drain();
  for (int f = 0; f < 12 && (model.updates_queued.size() > 0 || model.updates_waiting.size() > 0);
       f++) begin
    wait_ticks(1);
  end
  wait_ticks(env.tables.map_lead + 1);

  foreach (offsets[d]) begin
    // Write one list of updates right after a tick, so the next build takes all of it
    wait_ticks(1);
    host_events = {};
    frame = model.next_frame();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < EQD_PER_CHANNEL; k++) begin
        onu = EQD_FIRST_ONU + EQD_PER_CHANNEL * c + k;
        written[c][onu] = (int'(model.eqd(c, onu)) + 1000 + 97 * k + 31 * int'(d)) % (1 << EQD_W);
        write_eqd(c, onu, written[c][onu]);
      end
    end
    info($sformatf(
         "commit_eqd_restart: %0d updates per channel for the map of frame %0d, word reset at offset %0d from its last beat",
         EQD_PER_CHANNEL,
         frame,
         offsets[d]
         ));

    // Drop the reset pin at the offset, then settle the maps once their last beats are taken
    waited = 0;
    while (commit_beats_left(frame) > ((offsets[d] < 0) ? -offsets[d] : 0) &&
           waited < 2 * CORE_CYCLES_PER_FRAME) begin
      @(negedge clk_core);
      waited++;
    end
    if (offsets[d] > 0) wait_core(offsets[d]);
    @(negedge clk_word);
    #100;
    info("word reset");
    rst_word_n   = 0;
    tick_pending = 0;
    for (int i = 0; i < 40 && commit_beats_left(frame) > 0; i++) @(negedge clk_core);
    check(commit_beats_left(frame) == 0, $sformatf("map of frame %0d taken on every channel", frame));
    env.word_restart(current_frame, 1);
    repeat (4) @(negedge clk_word);
    #100;
    rst_word_n = 1;
    wait_ticks(env.tables.map_lead + 2);

    // Expect every update of the committed map in the table, each with its event
    host_drain_once();
    events_seen = 0;
    foreach (host_events[i]) begin
      if (host_events[i].kind == EVT_EQD_UPDATE && host_events[i].id >= EQD_FIRST_ONU &&
          host_events[i].id < EQD_FIRST_ONU + EQD_PER_CHANNEL * NUM_CHANNELS) begin
        events_seen++;
      end
    end
    check(events_seen == EQD_PER_CHANNEL * NUM_CHANNELS, $sformatf(
          "%0d EVT_EQD_UPDATE events for the %0d updates of the committed map",
          events_seen,
          EQD_PER_CHANNEL * NUM_CHANNELS
          ));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < EQD_PER_CHANNEL; k++) begin
        onu = EQD_FIRST_ONU + EQD_PER_CHANNEL * c + k;
        check(model.eqd(c, onu) == written[c][onu], $sformatf(
              "model holds EqD %0d of onu %0d on channel %0d, %0d written",
              model.eqd(c, onu),
              onu,
              c,
              written[c][onu]
              ));
        commit_read_eqd(c, onu, data);
        check(data[EQD_W-1:0] == model.eqd(c, onu), $sformatf(
              "EqD of onu %0d on channel %0d reads %0d after the restart, model %0d",
              onu,
              c,
              data[EQD_W-1:0],
              model.eqd(c, onu)
              ));
      end
    end
  end

  expect_outcomes(4 * NUM_CHANNELS);
  expect_strobes();
endtask
