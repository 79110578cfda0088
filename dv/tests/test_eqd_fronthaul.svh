// EqD moves of fronthaul ONUs

// Two fronthaul ONUs of a profile without guard, so that any EqD update blocks them, take one
// update each while the DU keeps their occurrences booked. ONU 19 drifts across a word and the
// host writes its new EqD at once. ONU 23 drifts across a word later and the residual filter
// queues its update. No map may carry a burst of an ONU in the frame its update blocks it.
task automatic test_eqd_fronthaul();
  localparam int unsigned HOST_ONU = 19;
  localparam int unsigned FILTER_ONU = 23;
  localparam int unsigned HOST_QUEUE = 100;
  localparam int unsigned FILTER_QUEUE = 101;
  localparam int unsigned REGION_OFFSET = 12_000;
  localparam int unsigned REGION_WORDS = 1000;
  localparam int unsigned REQUEST_WORDS = 24;
  localparam int unsigned REQUESTS_PER_FRAME = 10;
  localparam int unsigned FRAMES_BEFORE_WRITE = 6;
  localparam int unsigned FILTER_DELAY = 14;
  localparam int unsigned TAIL_FRAMES = BOOKING_HORIZON + 4;
  int unsigned queues[$];
  int unsigned onus[2];
  int unsigned settle;
  int unsigned crossing[2];
  int unsigned first_frame;
  int unsigned last_frame;
  int unsigned written;
  int unsigned blocked_frames;
  int unsigned blocked_bursts;
  int unsigned updates_seen[2];
  int unsigned previous[TB_CHANNELS][2];
  bit host_written;
  bit [1:0] channels;
  profile_entry_t profile;

  setup_profiles();
  profile = '0;
  profile.guard = 0;
  profile.preamble = 40;
  profile.delimiter = 8;
  profile.rx_reset_offset = 48;
  profile.agc_reset_offset = 36;
  profile.cdr_lock_offset = 20;
  write_profile(3, profile);
  reg_write(REG_FILTER_COUNT, 32'd2);
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  coop_next_entry[0] = 0;
  coop_next_entry[1] = 0;

  // Plain ONUs with dynamic traffic around the regions
  for (int o = 0; o < 8; o++) begin
    if (o % 4 == 3) continue;
    channels = channels_of(o);
    add_onu(o, o % 4, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels, 2 * o), 16, 0, 1200, 200, 800,
              3000);
  end

  // Each fronthaul ONU crosses one word boundary at a frame set here, drifting up
  settle = env.tables.map_lead + BOOKING_HORIZON + 4;
  onus[0] = HOST_ONU;
  onus[1] = FILTER_ONU;
  crossing[0] = current_frame + settle + FRAMES_BEFORE_WRITE;
  crossing[1] = crossing[0] + FILTER_DELAY;
  queues = {HOST_QUEUE, FILTER_QUEUE};
  for (int k = 0; k < 2; k++) begin
    channels = channels_of(onus[k]);
    add_onu(onus[k], 3, channels, $urandom_range(40_000, 500),
            1_000_000 - 1000 * (crossing[k] - current_frame), 1000);
    coop_add_queue(queues[k], onus[k], 4000, 32_000);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!channels[c]) continue;
      add_periodic(c, coop_next_entry[c], PERIODIC_FRONTHAUL, queues[k], onus[k],
                   REGION_OFFSET + 8000 * k + 500 * c, REGION_WORDS);
      coop_next_entry[c]++;
    end
  end

  start_building();
  coop_load_time();
  start_host_drain();
  wait_ticks(settle);
  first_frame = model.last_built_frame() + 1;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int k = 0; k < 2; k++) previous[c][k] = model.eqd(c, onus[k]);
  end
  info($sformatf("eqd_fronthaul: start-up updates settled, maps from frame %0d checked",
                 first_frame));

  // Keep every occurrence in the horizon booked, and write the host ONU's new EqD once it drifted
  host_written = 0;
  written = 0;
  while (current_frame < crossing[1] + env.tables.map_lead + 8) begin
    u_du.wait_safe();
    if (!host_written && current_frame >= crossing[0]) begin

      // Book the frame that the next build makes: a deadline a fifth of a frame into it books
      // it from any word of the safe window past word 2,400, and half a frame below that
      for (int d = 0; d < 2; d++) begin
        coop_post(HOST_QUEUE, REQUEST_WORDS, longint'(env.tables.map_lead + 1) * FRAME_NS +
                  ((d == 0) ? FRAME_NS / 5 : FRAME_NS / 2));
      end
      channels = channels_of(HOST_ONU);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (channels[c]) write_eqd(c, HOST_ONU, env.onus.eqd_at(c, HOST_ONU, '1) - 1);
      end
      host_written = 1;
      info($sformatf("eqd_fronthaul: EqD of ONU %0d written in frame %0d", HOST_ONU,
                     current_frame));
    end
    for (int i = 0; i < REQUESTS_PER_FRAME; i++) begin
      for (int k = 0; k < 2; k++) begin
        coop_post(queues[k], REQUEST_WORDS,
                  longint'($urandom_range(BOOKING_HORIZON * FRAME_NS, (env.tables.map_lead + 2) *
                                          FRAME_NS)));
      end
      written++;
    end
    u_du.wait_all_verdicts();
    wait_ticks(1);
  end
  info($sformatf("eqd_fronthaul: %0d request pairs sent", written));
  wait_ticks(TAIL_FRAMES);
  coop_drain();
  last_frame = model.last_built_frame() - env.tables.map_lead;

  // Find every map with an update of a fronthaul ONU and look for its bursts there
  blocked_frames = 0;
  blocked_bursts = 0;
  updates_seen[0] = 0;
  updates_seen[1] = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (longint unsigned f = first_frame; f <= last_frame; f++) begin
      elw_tb_frame_maps maps;
      bit [63:0] records[$];
      bit blocked[2];
      if (!env.sinks[c].frames.exists(f)) continue;
      maps = env.sinks[c].frames[f];
      if (!maps.finalized || maps.outcome == COMMIT_LOST) continue;
      records = (maps.outcome == COMMIT_FALLBACK) ? maps.fallback : maps.normal;
      blocked = '{0, 0};
      foreach (records[i]) begin
        map_eqd_t record;
        record = map_eqd_t'(records[i]);
        if (record.rec_type != MAP_EQD) continue;
        for (int k = 0; k < 2; k++) begin
          if (int'(record.onu) != onus[k]) continue;
          updates_seen[k]++;
          if (int'(record.eqd) != previous[c][k]) blocked[k] = 1;
          previous[c][k] = record.eqd;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (!blocked[k]) continue;
        blocked_frames++;
        foreach (records[i]) begin
          map_grant_t grant;
          grant = map_grant_t'(records[i]);
          if (grant.rec_type != MAP_GRANT || int'(grant.onu) != onus[k]) continue;
          blocked_bursts++;
          check(0, $sformatf(
                "channel %0d map of frame %0d blocks ONU %0d by its EqD update and grants it %0d words at word %0d%s",
                c, f, onus[k], grant.length, grant.start_word,
                grant.flags.fronthaul ? " in its fronthaul occurrence" : ""));
        end
      end
    end
  end
  for (int k = 0; k < 2; k++) begin
    check(updates_seen[k] > 0, $sformatf("ONU %0d got its EqD update in a checked map", onus[k]));
  end
  check(blocked_frames >= 2, $sformatf("%0d blocked frames of the fronthaul ONUs checked",
                                        blocked_frames));
  info($sformatf("eqd_fronthaul: %0d blocked frames, %0d bursts in them", blocked_frames,
                 blocked_bursts));

  expect_outcomes(8 * NUM_CHANNELS);
  expect_strobes();
  coop_expect_targets(written);
endtask
