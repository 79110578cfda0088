// Reset test

// Read the unexpected-delimiter counter of a channel
task automatic read_unexpected(int unsigned channel, output bit [31:0] count);
  reg_read(16'(TABLE_ONU_STATS + (NUM_ONUS + channel) * 4), count);
endtask

localparam int unsigned RESET_DRIFT_ONU = 0;
localparam int RESET_DRIFT_PER_FRAME = 50_000;
localparam int unsigned RESET_DRIFT_FIRST = 2;
localparam int unsigned RESET_DRIFT_WAIT = 20;

// Count the EqD updates of an ONU from a record index on that move it off a given EqD
function automatic int unsigned resets_eqd_updates(int unsigned onu, int unsigned first,
                                                   int unsigned eqd);
  map_eqd_t record;
  int unsigned count;
  count = 0;
  for (int i = first; i < env.eqd_records.size(); i++) begin
    record = map_eqd_t'(env.eqd_records[i]);
    if (record.onu == onu && record.eqd != eqd) count++;
  end
  return count;
endfunction

// Wait until an ONU gets an EqD update off a given EqD, for at most RESET_DRIFT_WAIT ticks
task automatic resets_wait_update(int unsigned onu, int unsigned first, int unsigned eqd,
                                  string when);
  repeat (RESET_DRIFT_WAIT) begin
    if (resets_eqd_updates(onu, first, eqd) > 0) break;
    wait_ticks(1);
  end
  check(resets_eqd_updates(onu, first, eqd) > 0, $sformatf("onu %0d got an EqD update %s", onu, when
        ));
endtask

// Core reset alone and word reset alone in mid-traffic, with an access right after each. With
// +reset_drift, ONU 0 drifts one word every 20 frames from just before the word reset, which
// comes while the effective frame of its first EqD update is still ahead. Its next crossing
// falls on the new timeline, where it must get its next update.
task automatic test_resets();
  bit [31:0] unexpected_before;
  bit [31:0] unexpected_after;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  int unsigned served_before;
  int unsigned normal_before;
  bit reset_drift;
  int unsigned records_before;
  int unsigned eqd_before;

  reset_drift = $test$plusargs("reset_drift");
  setup_basic();
  start_building();
  wait_ticks(env.tables.map_lead + 3);
  frame_start_check = 1;

  info("resets: core reset alone");
  wait_word(40_000);
  u_host.delay_max  = 0;
  u_host.tick_guard = 0;
  fork
    reset_core(24);
    begin
      // Hold a read through the reset, it must be served only after the release
      wait_core(4);
      u_host.read_expect(REG_ID, BLOCK_ID);
    end
  join
  u_host.read_expect(REG_CONTROL, 32'h0, 32'h1);
  u_host.read_expect(REG_MAP_LEAD, 32'd4, 32'hF);
  u_host.read_expect(REG_NEXT_FRAME, 32'h0);
  u_host.read_expect(REG_STATUS, 32'h2, 32'h1B);

  // Present a write in the first cycle after the next core reset ends
  wait_word(40_000);
  reset_core(8);
  u_host.write_expect(REG_QUANTUM, 32'd100, RESP_OKAY);
  u_host.read_expect(REG_QUANTUM, 32'd100, 32'hFFFF);
  u_host.delay_max  = 3;
  u_host.tick_guard = 1;
  reg_write(REG_QUANTUM, 32'd64);

  info("resets: building again after the core reset");
  setup_basic(0);
  start_building();
  wait_ticks(env.tables.map_lead + 4);
  check(env.measure.outcomes[COMMIT_NORMAL] > 0, "maps committed after the core reset");

  info("resets: word reset alone");
  read_unexpected(0, unexpected_before);
  drain_events(types, ids);
  served_before = dynamic_so_far(9);

  // Keep the delay of ONU 0 in whole words, start its drift and wait for its first update
  if (reset_drift) begin
    eqd_before = env.onus.eqd_at(0, RESET_DRIFT_ONU, current_frame);
    env.onus.set_fiber(RESET_DRIFT_ONU, env.onus.delay_words(RESET_DRIFT_ONU, current_frame),
                       1_000_000 - RESET_DRIFT_PER_FRAME * RESET_DRIFT_FIRST, RESET_DRIFT_PER_FRAME,
                       current_frame);
    records_before = env.eqd_records.size();
    info($sformatf(
         "resets: onu %0d drifts one word every %0d frames from frame %0d",
         RESET_DRIFT_ONU,
         1_000_000 / RESET_DRIFT_PER_FRAME,
         current_frame
         ));
    resets_wait_update(RESET_DRIFT_ONU, records_before, eqd_before, "before the word reset");
    eqd_before = env.onus.eqd_at(0, RESET_DRIFT_ONU, '1);
    records_before = env.eqd_records.size();
    info($sformatf(
         "resets: onu %0d updated to EqD %0d in frame %0d",
         RESET_DRIFT_ONU,
         eqd_before,
         current_frame
         ));
  end
  wait_word(30_000);
  fork
    begin
      @(negedge clk_word);
      #100;
      info("word reset");
      rst_word_n   = 0;
      tick_pending = 0;
      env.word_restart(current_frame);
      repeat (300) @(negedge clk_word);

      // Pulse the delimiter in the first word after the release
      g_channel[0].u_phy.pulse_after_release = RESET_SYNC_CYCLES;
      #100;
      rst_word_n = 1;
    end
    begin
      wait_core(200);
      u_host.tick_guard = 0;
      u_host.read_expect(REG_STATUS, 32'h0, 32'h2);
      while (rst_word_n !== 1'b1) @(negedge clk_core);
      u_host.read_expect(REG_ID, BLOCK_ID);
      u_host.tick_guard = 1;
    end
  join
  wait_ticks(1);
  u_host.read_expect(REG_STATUS, 32'h2, 32'h2);
  read_unexpected(0, unexpected_after);
  check(unexpected_after == unexpected_before + 1, $sformatf(
        "unexpected delimiters went from %0d to %0d after a pulse right after the word reset",
        unexpected_before,
        unexpected_after
        ));
  drain_events(types, ids);
  check(count_events(types, ids, EVT_TIMELINE_RESTART, 0) == 1, "EVT_TIMELINE_RESTART raised once");

  info("resets: reports and drift tracking resume on the new timeline");
  normal_before = env.measure.outcomes[COMMIT_NORMAL];
  wait_ticks(env.tables.map_lead + 6);
  check(env.measure.outcomes[COMMIT_NORMAL] >= normal_before + 4 * NUM_CHANNELS,
        "maps committed after the word reset");
  check(dynamic_so_far(9) > served_before, "queue 9 granted again after the word reset");
  check(frame_start_resets == 1, "frame_start_o watched through one word reset");

  // Run until the drifting ONU gets its update on the new timeline
  if (reset_drift) begin
    resets_wait_update(RESET_DRIFT_ONU, records_before, eqd_before, "on the new timeline");
    eqd_before = env.onus.eqd_at(0, RESET_DRIFT_ONU, '1);
    info($sformatf(
         "resets: onu %0d at EqD %0d in frame %0d of the new timeline",
         RESET_DRIFT_ONU,
         eqd_before,
         current_frame
         ));
  end
  expect_strobes();
endtask

localparam int unsigned REPLAY_QUEUES = 24;
localparam int unsigned REPLAY_LIMITED_QUEUE = 16;
localparam int unsigned REPLAY_LIMITED_RATE = 150;
localparam int unsigned REPLAY_LIMITED_BURST = 8000;
localparam int unsigned REPLAY_DEADLINE = 30_000;
localparam int unsigned REPLAY_STALL = 45_000;
localparam int unsigned REPLAY_RESET_WORDS = 200;
localparam int unsigned REPLAY_DRAIN_CYCLES = 4000;

// True once every channel's map of a frame, normal or fallback, has its last beat taken
function automatic bit replay_maps_taken(longint unsigned frame);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (!env.sinks[c].frames.exists(frame)) return 0;
    if (!env.sinks[c].frames[frame].normal_complete &&
        !env.sinks[c].frames[frame].fallback_complete) begin
      return 0;
    end
  end
  return 1;
endfunction

// Compare the granted bytes of every queue of the test with the model
task automatic replay_check_granted(string label, string when);
  bit [31:0] low;
  bit [31:0] high;
  longint unsigned granted;
  int unsigned differ;
  differ = 0;
  for (int q = 0; q < REPLAY_QUEUES; q++) begin
    reg_read(16'(TABLE_QUEUE_STATS + q * 16), low);
    reg_read(16'(TABLE_QUEUE_STATS + q * 16 + 4), high);
    granted = {16'(high), low};
    if (granted != model.granted_bytes[q]) begin
      differ++;
      info($sformatf(
           "%s: queue %0d counts %0d granted bytes %s, model %0d",
           label,
           q,
           granted,
           when,
           model.granted_bytes[q]
           ));
    end
  end
  check(differ == 0, $sformatf(
        "%s: granted bytes of %0d queues equal to the model %s, %0d differ",
        label,
        REPLAY_QUEUES,
        when,
        differ
        ));
endtask

// Restart the timeline right after the last beat of a map, so the replay of that map is cut
// by the restart, and compare the counters with the model. With fallback set, channel 0 stalls
// past the deadline and the map cut is its fallback, whose dropped grants are refunded.
task automatic replay_restart_round(bit fallback);
  longint unsigned frame;
  int unsigned restarts_before[TB_CHANNELS];
  int unsigned waited;
  int unsigned refunded;
  int unsigned busy;

  frame = latest_build() + 1;
  if (fallback) begin
    env.sinks[0].ready_mode   = READY_STALL;
    env.sinks[0].stall_frame  = frame;
    env.sinks[0].stall_cycles = REPLAY_STALL;
    env.sinks[0].stall_armed  = 1;
  end
  wait_ticks(1);
  check(latest_build() == frame, $sformatf("replay_restart: frame %0d built", frame));

  // Drop the word reset pin as soon as the framer has every map of the frame
  waited = 0;
  while (!replay_maps_taken(frame) && waited < 2 * FRAME_CORE_CYCLES) begin
    @(negedge clk_core);
    waited++;
  end
  check(replay_maps_taken(frame), $sformatf("replay_restart: maps of frame %0d taken", frame));
  for (int c = 0; c < NUM_CHANNELS; c++) restarts_before[c] = replay_restarts[c];
  @(negedge clk_word);
  #100;
  info($sformatf("word reset %0d core cycles after the maps of frame %0d", waited, frame));
  rst_word_n   = 0;
  tick_pending = 0;
  if (fallback) begin
    check(env.sinks[0].frames[frame].fallback_complete, $sformatf(
          "replay_restart: frame %0d committed as a fallback on channel 0", frame));
  end
  env.word_restart(current_frame, 1);
  if (fallback) begin
    refunded = 0;
    for (int q = 0; q < REPLAY_QUEUES; q++) refunded += model.pending_refund(q);
    check(refunded > 0, $sformatf(
          "replay_restart: the fallback refunds %0d words to the first sweep", refunded));
    env.sinks[0].ready_mode = READY_ALWAYS;
  end

  // Keep building off across the restart, so no map of the new timeline is counted yet
  u_host.tick_guard = 0;
  set_enable(0);
  repeat (REPLAY_RESET_WORDS) @(negedge clk_word);
  #100;
  rst_word_n = 1;
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  u_host.tick_guard = 1;
  busy = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) busy += replay_restarts[c] - restarts_before[c];
  check(busy > 0 && (!fallback || replay_restarts[0] > restarts_before[0]), $sformatf(
        "replay_restart: the restart finds the replay busy on %0d channels%s",
        busy,
        fallback ? ", channel 0 among them" : ""
        ));
  replay_check_granted("replay_restart", $sformatf(
                       "after the restart in the replay of frame %0d", frame));

  // Build again. The first sweep nets the refunds, and every map is compared with the model.
  set_enable(1);
  wait_ticks(env.tables.map_lead + 4);

  // Stop for one tick, so the model settles every map before the counters are read
  set_enable(0);
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  replay_check_granted("replay_restart", "after building again");
  set_enable(1);
  wait_ticks(2);
endtask

// Give eight more ONUs one saturated queue each, whose credit stays far below its cap, and set
// the map deadline for the fallback rounds
task automatic replay_setup();
  int unsigned onu;
  setup_basic();
  for (int k = 0; k < 8; k++) begin
    onu = 8 + k;
    add_random_onu(onu, k % 4, channels_of(onu));
    add_queue(REPLAY_LIMITED_QUEUE + k, onu, TIER_BEST_EFFORT, policy_of(channels_of(onu),
              REPLAY_LIMITED_QUEUE + k), 16, 0, REPLAY_LIMITED_BURST, 0, REPLAY_LIMITED_RATE, 0, 1);
  end
  reg_write(REG_MAP_DEADLINE, 32'(REPLAY_DEADLINE));
endtask

// A timeline restart in the replay of a normal map and then of a fallback map. The granted
// bytes are read back and compared with the model. The token buckets are compared through the
// maps built after the restart. Eight more ONUs get one saturated queue each, whose credit stays
// far below its cap, so its dynamic grant in the first build after the restart is its refill
// plus the refunds netted in that build's sweep.
task automatic test_replay_restart();
  replay_setup();
  start_building();
  wait_ticks(env.tables.map_lead + 3);

  info("replay_restart: restart in the replay of a normal map");
  replay_restart_round(0);
  info("replay_restart: restart in the replay of a fallback map");
  replay_restart_round(1);
  expect_outcomes(4 * NUM_CHANNELS, 1, 0);
  expect_strobes();
endtask
