// Bonded-queue test

// Count the settled frames of a span in which a queue had dynamic words on each channel
task automatic count_split(int unsigned queue, int unsigned home, longint unsigned first,
                           longint unsigned last, output int unsigned split_frames,
                           output int unsigned away_only);
  int unsigned home_words;
  int unsigned away_words;
  split_frames = 0;
  away_only = 0;
  for (longint unsigned f = first; f <= last; f++) begin
    home_words = queue_words(home, f, queue, 0);
    away_words = queue_words(1 - home, f, queue, 0);
    if (home_words > 0 && away_words > 0) split_frames++;
    if (home_words == 0 && away_words > 0) away_only++;
  end
endtask

// Count the settled normal maps of one channel
function automatic int unsigned normal_maps(int unsigned channel);
  int unsigned count;
  count = 0;
  foreach (env.sinks[channel].frames[f]) begin
    if (env.sinks[channel].frames[f].finalized &&
        env.sinks[channel].frames[f].outcome == COMMIT_NORMAL) begin
      count++;
    end
  end
  return count;
endfunction

// Bonded queues on two channels: a queue split across both channels in one frame under one
// bucket, spill from the home channel, an EqD per channel, one framer stalled into a fallback
// while the other runs, and a word reset with both channels carrying traffic
task automatic test_bonded();
  localparam int unsigned FIXED_ENTRIES = 9;
  localparam int unsigned FIXED_LENGTH = 4000;
  localparam int unsigned FIXED_SPACING = 5000;
  localparam int unsigned SPILL_QUEUE = 4;
  localparam int unsigned SPILL_ONU = 1;
  localparam int unsigned SPILL_RATE = 14_000;
  localparam int unsigned HOME1_QUEUE = 12;
  int unsigned ideal_eqd;
  bit moved;
  longint unsigned first_build;
  longint unsigned measured_first;
  longint unsigned measured_last;
  longint unsigned received_last;
  longint unsigned stall_frame;
  int unsigned split_frames;
  int unsigned away_only;
  int unsigned normal_before[TB_CHANNELS];
  bit [31:0] data;
  bit [7:0] types[$];
  bit [15:0] ids[$];

  if (NUM_CHANNELS != 2) begin
    check(0, "the bonded test needs the dual build");
    return;
  end
  setup_profiles();
  reg_write(REG_FILTER_COUNT, 32'd2);
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  reg_write(REG_MAP_DEADLINE, 32'd30_000);

  // Fixed entries of ONU 0 leave channel 0 about 11,000 free words
  add_random_onu(0, 0, 2'b01);
  add_queue(0, 0, TIER_NON_ASSURED, POLICY_CH0, 16, FIXED_ENTRIES * FIXED_LENGTH,
            FIXED_ENTRIES * FIXED_LENGTH, 0, FIXED_ENTRIES * FIXED_LENGTH, 0, 1);
  for (int k = 0; k < FIXED_ENTRIES; k++) begin
    add_periodic(0, k, PERIODIC_FIXED, 0, 0, 1000 + FIXED_SPACING * k, FIXED_LENGTH);
  end

  // Bonded queue whose assured rate exceeds its home channel, so it spills to channel 1. Its ONU
  // starts with an EqD one word short on channel 1 alone, which only channel 1 may correct.
  env.onus.set_fiber(SPILL_ONU, $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0,
                     current_frame);
  ideal_eqd = env.onus.eqd_initial[0][SPILL_ONU];
  env.onus.eqd_initial[1][SPILL_ONU] = ideal_eqd - 1;
  write_onu_tables(SPILL_ONU, 0, 2'b11);
  add_queue(SPILL_QUEUE, SPILL_ONU, TIER_NON_ASSURED, POLICY_BOTH_CH0, 16, 0, 24_000, SPILL_RATE,
            SPILL_RATE, 0, 1);
  env.measure.add_assured(SPILL_QUEUE, SPILL_RATE, env.tables.overhead_shadow(0));

  // Bonded queues at home on channel 1, which has room for them
  add_random_onu(2, 2, 2'b11);
  add_queue(8, 2, TIER_BEST_EFFORT, POLICY_BOTH_CH1, 8, 0, 1200, 0, 600, 3000);
  add_random_onu(3, 1, 2'b11);
  add_queue(HOME1_QUEUE, 3, TIER_NON_ASSURED, POLICY_BOTH_CH1, 16, 0, 1200, 300, 600, 0, 1);
  env.measure.add_assured(HOME1_QUEUE, 300, env.tables.overhead_shadow(1));

  // Background load on each channel alone
  add_random_onu(4, 3, 2'b10);
  add_queue(16, 4, TIER_BEST_EFFORT, POLICY_CH1, 32, 0, 40_000, 0, 20_000, 0, 1);
  add_random_onu(5, 2, 2'b01);
  add_queue(20, 5, TIER_BEST_EFFORT, POLICY_CH0, 4, 0, 4000, 0, 2000, 0, 1);

  start_building();
  first_build_after_tick(first_build);
  info($sformatf("bonded: first build after the commit is frame %0d", first_build));
  wait_ticks(env.tables.map_lead + 16);

  info("bonded: split across both channels under one bucket");
  measured_first = first_build + env.tables.map_lead + 2;
  measured_last  = latest_settled();
  count_split(SPILL_QUEUE, 0, measured_first, measured_last, split_frames, away_only);
  check(split_frames == measured_last - measured_first + 1, $sformatf(
        "queue %0d split across both channels in %0d of frames %0d to %0d",
        SPILL_QUEUE,
        split_frames,
        measured_first,
        measured_last
        ));
  check(away_only == 0, $sformatf(
        "queue %0d granted on channel 1 alone in %0d frames, its home channel 0 has room",
        SPILL_QUEUE,
        away_only
        ));
  count_split(HOME1_QUEUE, 1, measured_first, measured_last, split_frames, away_only);
  check(split_frames == 0 && away_only == 0, $sformatf(
        "queue %0d spilled from channel 1 in %0d frames, its home channel has room",
        HOME1_QUEUE,
        split_frames + away_only
        ));
  check_bucket_bound("bonded dynamic words within one bucket", SPILL_QUEUE, 0, first_build,
                     measured_last, 0, SPILL_RATE);
  // Measure the frames whose bursts have all arrived
  received_last = current_frame - 2;
  env.measure.check_assured(measured_first, received_last);

  info("bonded: EqD per channel");
  moved = env.onus.eqd_initial[0][SPILL_ONU] != ideal_eqd;
  foreach (env.onus.eqd_history[0][SPILL_ONU][i]) begin
    if (env.onus.eqd_history[0][SPILL_ONU][i].eqd != ideal_eqd) moved = 1;
  end
  check(!moved, $sformatf("onu %0d kept its channel 0 EqD of %0d", SPILL_ONU, ideal_eqd));
  check(env.onus.eqd_at(1, SPILL_ONU, '1) == ideal_eqd, $sformatf(
        "onu %0d applies a channel 1 EqD of %0d, corrected from %0d",
        SPILL_ONU,
        env.onus.eqd_at(
            1, SPILL_ONU, '1
        ),
        ideal_eqd - 1
        ));
  reg_read(16'(TABLE_EQD + SPILL_ONU * 4), data);
  check(data[EQD_W-1:0] == ideal_eqd, $sformatf(
        "channel 0 EqD of onu %0d reads %0d, kept at %0d", SPILL_ONU, data[EQD_W-1:0], ideal_eqd));
  reg_read(16'(TABLE_EQD + CHANNEL_STRIDE + SPILL_ONU * 4), data);
  check(
      data[EQD_W-1:0] == ideal_eqd, $sformatf(
      "channel 1 EqD of onu %0d reads %0d, corrected to %0d", SPILL_ONU, data[EQD_W-1:0], ideal_eqd
      ));

  info("bonded: channel 1 framer stalls into a fallback while channel 0 runs");
  drain_events(types, ids);
  stall_frame = latest_build() + 2;
  env.sinks[1].ready_mode = READY_STALL;
  env.sinks[1].stall_frame = stall_frame;
  env.sinks[1].stall_cycles = 45_000;
  env.sinks[1].stall_armed = 1;
  wait_ticks(4);
  check(env.sinks[1].state(stall_frame).outcome == COMMIT_FALLBACK, $sformatf(
        "channel 1 frame %0d committed as a fallback", stall_frame));
  check(env.sinks[0].state(stall_frame).outcome == COMMIT_NORMAL, $sformatf(
        "channel 0 frame %0d committed as a normal map", stall_frame));
  check(queue_words(0, stall_frame, SPILL_QUEUE, 0) > 0 && queue_words(
        1, stall_frame, SPILL_QUEUE, 0) == 0, $sformatf(
        "queue %0d kept its channel 0 words and lost its channel 1 words in frame %0d",
        SPILL_QUEUE,
        stall_frame
        ));
  drain_events(types, ids);
  check(count_events(types, ids, EVT_MAP_FALLBACK, 1) == 1 && count_events(
        types, ids, EVT_MAP_FALLBACK, 0) == 0, "EVT_MAP_FALLBACK raised once, for channel 1");
  env.sinks[1].ready_mode = READY_ALWAYS;
  wait_ticks(3);
  count_split(SPILL_QUEUE, 0, stall_frame + 1, latest_settled(), split_frames, away_only);
  check(split_frames > 0, $sformatf(
        "queue %0d split across both channels again after the fallback", SPILL_QUEUE));
  check_bucket_bound("bonded dynamic words within one bucket across a fallback", SPILL_QUEUE, 0,
                     first_build, latest_settled(), 0, SPILL_RATE);

  info("bonded: word reset with both channels carrying traffic");
  drain_events(types, ids);
  wait_word(30_000);
  word_reset(300);
  wait_ticks(1);
  u_host.read_expect(REG_STATUS, 32'h2, 32'h2);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_TIMELINE_RESTART, 0) == 1, "EVT_TIMELINE_RESTART raised once");
  for (int c = 0; c < NUM_CHANNELS; c++) normal_before[c] = normal_maps(c);
  wait_ticks(env.tables.map_lead + 6);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(normal_maps(c) >= normal_before[c] + 4, $sformatf(
          "channel %0d committed %0d normal maps after the word reset",
          c,
          normal_maps(
              c
          ) - normal_before[c]
          ));
  end
  count_split(SPILL_QUEUE, 0, 0, latest_settled(), split_frames, away_only);
  check(split_frames > 0, $sformatf(
        "queue %0d split across both channels on the new timeline", SPILL_QUEUE));
  expect_outcomes(20 * NUM_CHANNELS, 1, 0);
  expect_strobes();
endtask
