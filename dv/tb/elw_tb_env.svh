// Testbench environment

class elw_tb_build;
  longint unsigned frame;
  longint unsigned tick_cycle;
  bit channel_built[TB_CHANNELS];
  int unsigned credit[NUM_QUEUES];
  bit finalized;
endclass



class elw_tb_env;
  elw_tb_tables tables;
  elw_tb_onus onus;
  elw_tb_measure measure;
  elw_tb_coop coop;
  elw_tb_receiver receivers[TB_CHANNELS];
  elw_tb_map_sink sinks[TB_CHANNELS];
  elw_tb_build builds[longint unsigned];
  int unsigned maps_compared;
  int unsigned dynamic_grants[int unsigned];
  bit [63:0] eqd_records[$];
  longint unsigned last_grant_frame[int unsigned];
  int unsigned windows_seen;
  int unsigned split_grants[int unsigned];

  function new();
    tables  = new;
    onus    = new;
    measure = new;
    coop    = new;
    for (int c = 0; c < TB_CHANNELS; c++) begin
      receivers[c] = new(c);
      sinks[c] = new(c);
    end
  endfunction

  // Settle the previous builds, then tick the model and note the new build
  function void frame_tick(int unsigned rx_frame);
    longint unsigned keys[$];
    foreach (builds[f]) keys.push_back(f);
    foreach (keys[i]) begin
      if (!builds[keys[i]].finalized) finalize(builds[keys[i]]);
      if (keys[i] + 8 < rx_frame) builds.delete(keys[i]);
    end
    tables.frame_tick();
    onus.frame_tick();
    model.frame_tick(rx_frame);
    coop.frame_tick(tables);
    ticks_done++;
    for (longint unsigned t = rx_frame + MIN_LEAD; t <= rx_frame + MAX_LEAD + 1; t++) begin
      for (int c = 0; c < num_channels; c++) begin
        if (builds.exists(t) && builds[t].channel_built[c]) continue;
        if (!model.has_map(c, t)) continue;
        if (!builds.exists(t)) begin
          builds[t] = new;
          builds[t].frame = t;
          builds[t].tick_cycle = frame_start_cycle;
          for (int q = 0; q < NUM_QUEUES; q++) builds[t].credit[q] = model.credit_words(q);
        end
        builds[t].channel_built[c] = 1;
      end
    end
  endfunction

  function void finalize(elw_tb_build build);
    int unsigned dynamic_words[int unsigned];
    build.finalized = 1;
    for (int c = 0; c < num_channels; c++) begin
      elw_tb_frame_maps maps;
      bit [63:0] expected[$];
      bit [63:0] expected_fallback[$];
      int unsigned result;
      if (!build.channel_built[c]) continue;
      result = sinks[c].outcome(build.frame);
      maps   = sinks[c].state(build.frame);
      model.map_outcome(c, build.frame, result);
      measure.outcomes[result]++;
      model.get_map(c, build.frame, expected);
      if (maps.valid_seen) begin
        measure.emission(c, build.frame, maps.first_valid_cycle - build.tick_cycle);
      end
      case (result)
        COMMIT_NORMAL: begin
          compare_records($sformatf("channel %0d map of frame %0d", c, build.frame), maps.normal,
                          expected, 0);
          commit_map(c, build.frame, maps.normal, dynamic_words);
        end
        COMMIT_FALLBACK: begin
          model.get_fallback(c, build.frame, expected_fallback);
          compare_records($sformatf("channel %0d aborted map of frame %0d", c, build.frame),
                          maps.normal, expected, 1);
          compare_records($sformatf("channel %0d fallback of frame %0d", c, build.frame),
                          maps.fallback, expected_fallback, 0);
          commit_map(c, build.frame, maps.fallback, dynamic_words);
          info($sformatf("channel %0d frame %0d committed as a fallback", c, build.frame));
        end
        default: begin
          model.get_fallback(c, build.frame, expected_fallback);
          compare_records($sformatf("channel %0d aborted map of frame %0d", c, build.frame),
                          maps.normal, expected, 1);
          compare_records($sformatf("channel %0d aborted fallback of frame %0d", c, build.frame),
                          maps.fallback, expected_fallback, 1);
          info($sformatf("channel %0d frame %0d lost", c, build.frame));
        end
      endcase
      coop.map_settled(c, build.frame, result, maps, tables);
      maps_compared++;
    end

    // Check granted dynamic words against the credit after refill
    foreach (dynamic_words[q]) begin
      check(dynamic_words[q] <= build.credit[q], $sformatf(
            "queue %0d granted %0d dynamic words in frame %0d with %0d words of credit",
            q,
            dynamic_words[q],
            build.frame,
            build.credit[q]
            ));
      if (!dynamic_grants.exists(q)) dynamic_grants[q] = 0;
      dynamic_grants[q] += dynamic_words[q];
    end
  endfunction

  // Hand a committed map to the ONUs, the receiver and the placement checks
  function void commit_map(int unsigned channel, longint unsigned frame, bit [63:0] records[$],
                           ref int unsigned dynamic_words[int unsigned]);
    elw_expected_t expected[$];
    elw_tb_burst burst;
    map_grant_t grant;
    map_grant_t previous;
    bit have_previous;
    int unsigned dynamic_records[int unsigned];
    have_previous = 0;
    if (records.size() > measure.largest_map) measure.largest_map = records.size();
    model.get_expected(channel, frame, expected);
    receivers[channel].add_expected(expected);
    burst = null;
    foreach (records[i]) begin
      if (records[i][63:60] == MAP_EQD) begin
        onus.apply_eqd(channel, map_eqd_t'(records[i]));
        eqd_records.push_back(records[i]);
        continue;
      end
      if (records[i][63:60] != MAP_GRANT) continue;
      grant = map_grant_t'(records[i]);
      if (!grant.flags.ranging) last_grant_frame[grant.onu] = frame;
      if (have_previous) begin
        check(grant.start_word >= previous.start_word, $sformatf(
              "channel %0d frame %0d grants out of start order at record %0d", channel, frame, i));
      end
      if (!grant.flags.fixed && !grant.flags.fronthaul && !grant.flags.ranging) begin
        if (!dynamic_words.exists(grant.queue)) dynamic_words[grant.queue] = 0;
        if (!dynamic_records.exists(grant.queue)) dynamic_records[grant.queue] = 0;
        dynamic_words[grant.queue] += grant.length;
        dynamic_records[grant.queue]++;
      end
      if (grant.flags.ranging) begin
        if (burst != null) close_burst(burst);
        burst = null;
        add_window(channel, frame, grant);
      end else if (grant.flags.first || burst == null) begin
        check(grant.flags.first, $sformatf(
              "channel %0d frame %0d grant of onu %0d continues no burst", channel, frame, grant.onu
              ));
        if (burst != null) close_burst(burst);
        burst = new;
        burst.channel = channel;
        burst.onu = grant.onu;
        burst.profile = grant.profile;
        burst.frame = frame;
        burst.ideal = absolute_word(frame, grant.start_word);
        burst.grants.push_back(records[i]);
        burst.payload = grant.length;
      end else begin
        check(grant.onu == burst.onu && absolute_word(frame, grant.start_word
              ) == burst.ideal + burst.payload, $sformatf(
              "channel %0d frame %0d grant of onu %0d at %0d does not follow its burst",
              channel,
              frame,
              grant.onu,
              grant.start_word
              ));
        burst.grants.push_back(records[i]);
        burst.payload += grant.length;
      end
      previous = grant;
      have_previous = 1;
    end
    if (burst != null) close_burst(burst);
    foreach (dynamic_records[q]) begin
      if (dynamic_records[q] < 2) continue;
      if (!split_grants.exists(q)) split_grants[q] = 0;
      split_grants[q]++;
    end
  endfunction

  function void add_window(int unsigned channel, longint unsigned frame, map_grant_t grant);
    span_t span;
    span.start  = absolute_word(frame, grant.start_word);
    span.finish = span.start + {grant.length_high, grant.length};
    span.onu    = grant.onu;
    span.frame  = frame;
    span.window = 1;
    windows_seen++;
    receivers[channel].add_span(receivers[channel].ideal_spans, span, "quiet window");
  endfunction

  // Place a burst on the ideal and actual timelines and schedule it
  function void close_burst(elw_tb_burst burst);
    span_t span;
    longint error;
    int unsigned head;
    onus.plan_burst(burst);
    coop.burst_planned(burst);
    head = tables.footprint_head(burst.profile);
    span.onu = burst.onu;
    span.frame = burst.frame;
    span.window = 0;
    span.start = burst.ideal - head;
    span.finish = burst.ideal + burst.payload + tables.drift_margin;
    receivers[burst.channel].add_span(receivers[burst.channel].ideal_spans, span, "footprint");
    if (!burst.missing && !burst.late) begin
      span.start  = burst.arrival - tables.burst_head(burst.profile);
      span.finish = burst.arrival + burst.payload;
      receivers[burst.channel].add_span(receivers[burst.channel].actual_spans, span,
                                        "actual burst");
      error = longint'(burst.arrival) - longint'(burst.ideal);
      begin
        check(error <= longint'(tables.drift_margin) && -error <= longint'(tables.drift_margin),
              $sformatf(
              "channel %0d onu %0d frame %0d arrives %0d words off its start word",
              burst.channel,
              burst.onu,
              burst.frame,
              error
              ));
      end
    end
    receivers[burst.channel].add_burst(burst);
    if (verbose) begin
      info($sformatf(
           "channel %0d frame %0d onu %0d burst at %0d, %0d words, arrives %0d, missing %0d",
           burst.channel,
           burst.frame,
           burst.onu,
           burst.ideal % FRAME_WORDS,
           burst.payload,
           longint'(burst.arrival) - longint'(burst.ideal),
           burst.missing
           ));
    end
  endfunction

  // A map, normal or fallback, whose last beat the framer took before the reset has committed,
  // so with settle_committed set its build is settled before the model restarts
  function void word_restart(longint unsigned last_frame, bit settle_committed = 0);
    longint unsigned keys[$];
    if (settle_committed) begin
      foreach (builds[f]) if (!builds[f].finalized && committed_everywhere(builds[f])) keys.push_back(f);
      foreach (keys[i]) finalize(builds[keys[i]]);
    end
    model.word_restart();
    coop.word_restart();
    onus.word_restart(last_frame);
    builds.delete();
    for (int c = 0; c < TB_CHANNELS; c++) begin
      receivers[c].restart();
      sinks[c].frames.delete();
      sinks[c].tolerate_truncation = sinks[c].assembling;
    end
    frame_seen = 0;
  endfunction

  function bit committed_everywhere(elw_tb_build build);
    for (int c = 0; c < num_channels; c++) begin
      if (!build.channel_built[c]) continue;
      if (!sinks[c].frames.exists(build.frame)) return 0;
      if (!sinks[c].frames[build.frame].normal_complete &&
          !sinks[c].frames[build.frame].fallback_complete) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Settle what the framer holds, then return the model to reset
  function void core_reset();
    longint unsigned keys[$];
    foreach (builds[f]) keys.push_back(f);
    foreach (keys[i]) if (!builds[keys[i]].finalized) finalize(builds[keys[i]]);
    model.core_reset();
    tables.reset();
    builds.delete();
    for (int c = 0; c < TB_CHANNELS; c++) sinks[c].clear();
  endfunction
endclass
