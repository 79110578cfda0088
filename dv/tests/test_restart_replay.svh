// Map replay across a timeline restart

localparam int unsigned LASTBEAT_EQD_ONU = 60;
localparam int unsigned LASTBEAT_DROP_NORMAL = 24_000;
localparam int unsigned LASTBEAT_DROP_FALLBACK = 50_000;
localparam int unsigned LASTBEAT_HEADER_HOLD = REPLAY_DEADLINE + 5_000;
localparam int unsigned LASTBEAT_RESET_CYCLES = 300;
localparam int unsigned LASTBEAT_TRIES = 3;
localparam int LASTBEAT_NOT_TAKEN = 1_000_000;
localparam int unsigned SWEEP_LAST_BEAT = 45_000;
localparam int unsigned SWEEP_FIRST_ONU = 16;
localparam int unsigned SWEEP_ONUS = 60;
localparam int unsigned SWEEP_QUEUES_PER_ONU = 8;
localparam int unsigned SWEEP_FIRST_QUEUE = 32;
localparam int unsigned SWEEP_RATE = 40;

longint unsigned lastbeat_counted[REPLAY_QUEUES];
longint unsigned lastbeat_modelled[REPLAY_QUEUES];
longint unsigned lastbeat_latency;
bit lastbeat_on_release;
int unsigned lastbeat_fallbacks;

// Count the events of one kind and identifier from a position on, as the host read them or as the
// model raised them
function automatic int unsigned lastbeat_events(bit host, int unsigned from, event_type_e kind,
                                                int unsigned id);
  int unsigned count;
  count = 0;
  if (host) begin
    for (int i = from; i < host_events.size(); i++) begin
      if (host_events[i].kind == kind && host_events[i].id == id) count++;
    end
  end else begin
    for (int i = from; i < model.events.size(); i++) begin
      if (model.events[i].kind == kind && model.events[i].id == id) count++;
    end
  end
  return count;
endfunction

// Compare the EqD updates, map outcomes and restarts the host read with the model's
task automatic lastbeat_check_events(string label, int unsigned host_from, int unsigned model_from);
  event_type_e kinds[$];
  int unsigned ids[$];
  int unsigned seen;
  int unsigned expected;

  for (int c = 0; c < NUM_CHANNELS; c++) begin
    kinds.push_back(EVT_EQD_UPDATE);
    ids.push_back(LASTBEAT_EQD_ONU + c);
    kinds.push_back(EVT_MAP_FALLBACK);
    ids.push_back(c);
    kinds.push_back(EVT_MAP_LOST);
    ids.push_back(c);
  end
  kinds.push_back(EVT_TIMELINE_RESTART);
  ids.push_back(0);

  foreach (kinds[k]) begin
    seen = lastbeat_events(1, host_from, kinds[k], ids[k]);
    expected = lastbeat_events(0, model_from, kinds[k], ids[k]);
    check(seen == expected, $sformatf(
          "%s: host read %0d %s events of id %0d, model %0d",
          label,
          seen,
          kinds[k].name(),
          ids[k],
          expected
          ));
  end
endtask

// Compare the granted bytes each queue gained since the last call with the model's gain, so that
// a round that differs does not carry into the rounds after it
task automatic lastbeat_check_granted(string label, string when);
  bit [31:0] low;
  bit [31:0] high;
  longint unsigned counted;
  int unsigned differ;
  differ = 0;
  for (int q = 0; q < REPLAY_QUEUES; q++) begin
    reg_read(16'(TABLE_QUEUE_STATS + q * 16), low);
    reg_read(16'(TABLE_QUEUE_STATS + q * 16 + 4), high);
    counted = {16'(high), low};
    if (counted - lastbeat_counted[q] != model.granted_bytes[q] - lastbeat_modelled[q]) begin
      differ++;
      info($sformatf(
           "%s: queue %0d gained %0d granted bytes %s, the model %0d",
           label,
           q,
           counted - lastbeat_counted[q],
           when,
           model.granted_bytes[q] - lastbeat_modelled[q]
           ));
    end
    lastbeat_counted[q]  = counted;
    lastbeat_modelled[q] = model.granted_bytes[q];
  end
  check(differ == 0, $sformatf(
        "%s: granted bytes of %0d queues gained as in the model %s, %0d differ",
        label,
        REPLAY_QUEUES,
        when,
        differ
        ));
endtask

// Compare the EqD entries of the update ONUs with the model
task automatic lastbeat_check_table(string label);
  bit [31:0] data;
  int unsigned onu;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    onu = LASTBEAT_EQD_ONU + c;
    reg_read(16'(TABLE_EQD + c * CHANNEL_STRIDE + onu * 4), data);
    check(data[EQD_W-1:0] == model.eqd(c, onu), $sformatf(
          "%s: channel %0d EqD of onu %0d reads %0d, model %0d",
          label,
          c,
          onu,
          data[EQD_W-1:0],
          model.eqd(
              c, onu
          )
          ));
  end
endtask

// Drop the word reset pin in the next cycle at or after drop_cycle and raise it in release_cycle
// or after a number of words, whichever is given. The model restarts in the cycle after the one
// in which the core sees the restart, so it first settles every map whose last beat came by then.
task automatic restart_at(longint unsigned drop_cycle, longint unsigned release_cycle,
                          int unsigned release_words);
  int unsigned restarts_before;
  restarts_before = restarts_seen;
  while (core_cycle < drop_cycle) @(negedge clk_core);
  #100;
  info("word reset");
  u_host.tick_guard = 0;
  rst_word_n = 0;
  tick_pending = 0;
  fork
    begin
      if (release_words != 0) begin
        repeat (release_words) @(negedge clk_word);
      end else begin
        while (core_cycle < release_cycle) @(negedge clk_core);
      end
      #100;
      rst_word_n = 1;
    end
    begin
      while (restarts_seen == restarts_before || core_cycle <= restart_cycle) @(negedge clk_core);
      env.word_restart(current_frame, 1);
    end
  join
endtask

// One map, built after a number of ticks of building, with one EqD update per channel when eqd is
// set and as a fallback when fallback is set, whose last beat the framer takes offset cycles from
// the cycle in which the core sees a word reset. Building stays off across the restart, so the
// counters read after it hold the old timeline only. Returns the offset at which the beat was
// taken.
task automatic lastbeat_round(int unsigned ticks, bit eqd, bit fallback, int offset,
                              output int taken);
  longint unsigned frame;
  longint unsigned drop_cycle;
  longint unsigned release_cycle;
  longint unsigned event_cycle;
  int unsigned host_from;
  int unsigned model_from;
  int unsigned onu;
  int channel_taken;
  int unsigned refunded;
  string kind;
  string updates;
  string label;

  kind = fallback ? "fallback" : "normal map";
  updates = eqd ? "with" : "without";
  label = $sformatf("restart_lastbeat: %s %s EqD updates, last beat at %0d", kind, updates, offset);

  // Build again after the previous restart, then write the updates for the next build
  set_enable(1);
  wait_ticks(ticks);
  host_drain_once();
  host_from  = host_events.size();
  model_from = model.events.size();
  if (eqd) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      onu = LASTBEAT_EQD_ONU + c;
      write_eqd(c, onu, (int'(model.eqd(c, onu)) + 40 + c) % (1 << EQD_W));
    end
  end

  // Hold the last beat of the map just built
  wait_ticks(1);
  frame = model.last_built_frame();
  drop_cycle = frame_start_cycle + (fallback ? LASTBEAT_DROP_FALLBACK : LASTBEAT_DROP_NORMAL);
  release_cycle = drop_cycle + LASTBEAT_RESET_CYCLES;
  event_cycle = lastbeat_on_release ? release_cycle : drop_cycle;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (fallback) env.sinks[c].hold_map(frame, frame_start_cycle + LASTBEAT_HEADER_HOLD);
    if (offset >= 0) begin
      env.sinks[c].hold_last_restart(frame, fallback, offset);
    end else begin
      env.sinks[c].hold_last(frame, fallback, 0, longint'(event_cycle + lastbeat_latency) + offset);
    end
  end
  info($sformatf("%s, frame %0d", label, frame));
  set_enable(0);

  restart_at(drop_cycle, release_cycle, 0);
  refunded = 0;
  for (int q = 0; q < NUM_QUEUES; q++) refunded += model.pending_refund(q);
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  u_host.tick_guard = 1;

  // Find the cycle of the last beat from the restart
  taken = LASTBEAT_NOT_TAKEN;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (env.sinks[c].hold_armed) begin
      info($sformatf("%s: channel %0d never offered the held last beat", label, c));
      env.sinks[c].hold_armed = 0;
      channel_taken = LASTBEAT_NOT_TAKEN;
    end else begin
      channel_taken = int'(longint'(env.sinks[c].hold_taken_cycle) - longint'(restart_cycle));
    end
    if (c == 0) taken = channel_taken;
    else if (channel_taken != taken) taken = LASTBEAT_NOT_TAKEN;
  end

  // Note the restart latency from the pin edge that caused it, for the rounds before the restart
  lastbeat_on_release = restart_cycle > release_cycle;
  event_cycle = lastbeat_on_release ? release_cycle : drop_cycle;
  lastbeat_latency = restart_cycle - event_cycle;
  info($sformatf(
       "%s: the core saw the restart %0d cycles after the pin %s, the framer took the last beat at %0d",
       label,
       lastbeat_latency,
       lastbeat_on_release ? "rose" : "fell",
       taken
       ));
  if (fallback && taken <= 0) begin
    lastbeat_fallbacks++;
    check(refunded > 0, $sformatf(
          "%s: the model refunds %0d words of the fallback to the next sweep", label, refunded));
  end

  // Compare the counters, the EqD table and the events with the model
  lastbeat_check_granted(label, $sformatf("after the restart at the last beat of frame %0d", frame
                         ));
  lastbeat_check_table(label);
  host_drain_once();
  lastbeat_check_events(label, host_from, model_from);
endtask

// Run a round until the last beat falls at the offset, since an offset before the restart rests
// on the latency of the earlier rounds. A fallback is built once the reports after the restart
// give dynamic grants for it to drop.
task automatic lastbeat_case(bit eqd, bit fallback, int offset);
  int taken;
  for (int t = 0; t < LASTBEAT_TRIES; t++) begin
    lastbeat_round(fallback ? env.tables.map_lead + 1 : 1, eqd, fallback, offset, taken);
    if (taken == offset) break;
  end
  check(taken == offset, $sformatf(
        "restart_lastbeat: the framer took the last beat at %0d from the restart, %0d wanted",
        taken,
        offset
        ));
endtask

// The last beat of a map taken one cycle before, in and one cycle after the cycle in which the
// core sees a timeline restart, for normal maps without and with EqD updates and for fallbacks
// with EqD updates. The granted bytes, the EqD table and its events are compared with the model
// after each restart, and the token buckets through the maps of the next build.
task automatic test_restart_lastbeat();
  replay_setup();
  for (int c = 0; c < NUM_CHANNELS; c++) add_random_onu(LASTBEAT_EQD_ONU + c, 0, 2'(1 << c));

  // Run at the least lead, so that each round needs few frames
  reg_write(REG_MAP_LEAD, 32'(MIN_LEAD));
  start_building();
  wait_ticks(env.tables.map_lead + 2);
  lastbeat_fallbacks = 0;
  lastbeat_counted   = '{default: 0};
  lastbeat_modelled  = '{default: 0};

  // Measure the restart latency in the first round, which times its beat by the restart itself.
  // Run the other beats in the restart cycle last in their group, because a missed EqD write
  // stays in the table and missed refunds move the buckets of the next build.
  lastbeat_case(0, 0, 0);
  lastbeat_case(0, 0, -1);
  lastbeat_case(0, 0, 1);
  lastbeat_case(1, 0, -1);
  lastbeat_case(1, 0, 1);
  lastbeat_case(1, 0, 0);
  lastbeat_case(1, 1, -1);
  lastbeat_case(1, 1, 1);
  lastbeat_case(1, 1, 0);

  // Build until the reports come back and the maps show the buckets, then read the counters
  set_enable(1);
  wait_ticks(env.tables.map_lead + 3);
  set_enable(0);
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  lastbeat_check_granted("restart_lastbeat", "after building again");
  info($sformatf(
       "restart_lastbeat: %0d cut maps taken after their restart", env.sinks[0].cut_maps_taken));
  expect_outcomes(NUM_CHANNELS, lastbeat_fallbacks * NUM_CHANNELS, 0);
  expect_strobes();
endtask

// A fallback map of the next build whose last beat the framer takes right before a word reset of
// the given length, with building left on. The replay's refunds must be netted in the final sweep
// of the first build of the new timeline, which starts right after the release.
task automatic sweep_round(int unsigned reset_words);
  longint unsigned frame;
  longint unsigned taken_cycle;
  longint unsigned restart_seen;
  int unsigned refunded;

  wait_ticks(1);
  frame = model.last_built_frame();
  taken_cycle = frame_start_cycle + SWEEP_LAST_BEAT;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].hold_map(frame, frame_start_cycle + LASTBEAT_HEADER_HOLD);
    env.sinks[c].hold_last(frame, 1, 0, taken_cycle);
  end
  info($sformatf(
       "refund_first_sweep: fallback of frame %0d, word reset of %0d words after its last beat",
       frame,
       reset_words
       ));

  // Drop the pin in the cycle after the last beat
  while (core_cycle <= taken_cycle) @(negedge clk_core);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(env.sinks[c].frames.exists(frame) && env.sinks[c].frames[frame].fallback_complete,
          $sformatf("refund_first_sweep: channel %0d fallback of frame %0d taken", c, frame));
  end
  restart_at(core_cycle, 0, reset_words);
  restart_seen = restart_cycle;
  refunded = 0;
  for (int q = 0; q < REPLAY_QUEUES; q++) refunded += model.pending_refund(q);
  check(refunded > 0, $sformatf(
        "refund_first_sweep: the fallback refunds %0d words to the first sweep", refunded));

  // Let the first build of the new timeline net the refunds, and compare its maps at the next tick
  wait_ticks(1);
  u_host.tick_guard = 1;
  info($sformatf(
       "refund_first_sweep: frame start %0d core cycles from the restart, first build of frame %0d",
       longint'(frame_start_cycle) - longint'(restart_seen),
       model.last_built_frame()
       ));
  wait_ticks(1);
endtask

// Give 60 more ONUs eight saturated queues each at a low rate, so that every map holds several
// hundred grant records and the replay of a fallback takes long
task automatic sweep_add_load();
  int unsigned onu;
  int unsigned queue;
  for (int o = 0; o < SWEEP_ONUS; o++) begin
    onu = SWEEP_FIRST_ONU + o;
    add_random_onu(onu, o % 4, channels_of(onu));
    for (int k = 0; k < SWEEP_QUEUES_PER_ONU; k++) begin
      queue = SWEEP_FIRST_QUEUE + SWEEP_QUEUES_PER_ONU * o + k;
      add_queue(queue, onu, TIER_BEST_EFFORT, policy_of(channels_of(onu), queue), 16, 0, 200, 0,
                SWEEP_RATE, 0, 1);
    end
  end
endtask

// Fallbacks of several hundred records whose replay a word reset cuts, with building on across
// the restart. The core sees the restart a few cycles after the pin rises, and the first frame
// tick of the new timeline comes with it, so the reset length, from one word to a few hundred,
// sets how much of the replay is left when the first build starts. Every map is compared with the
// model, whose first sweep nets the refunds, and the granted bytes are read at the end.
task automatic test_refund_first_sweep();
  int unsigned lengths[$];
  lengths = {1, 4, 16, 64, 256};
  replay_setup();
  sweep_add_load();
  start_building();
  wait_ticks(env.tables.map_lead + 2);
  foreach (lengths[i]) sweep_round(lengths[i]);
  set_enable(0);
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  replay_check_granted("refund_first_sweep", "after the last restart");
  expect_outcomes(NUM_CHANNELS, lengths.size() * NUM_CHANNELS, 0);
  expect_strobes();
endtask
