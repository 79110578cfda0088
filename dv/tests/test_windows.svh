// Multi-frame quiet window tests

typedef struct {
  int unsigned channel;
  int unsigned onu;
  bit discovery;
  longint unsigned frame;
  longint unsigned first;
  longint unsigned stop;
} window_span_t;

typedef host_event_t window_event_t;

localparam int unsigned RANGING_CHANNEL_BIT = 19;

window_span_t window_spans[$];
bit window_maps_seen[longint unsigned];
bit window_spans_checked[longint unsigned];
window_event_t window_events[$];
window_span_t window_plans[longint unsigned];
int unsigned window_answer_offsets[$];
int unsigned window_arrivals_checked;
int unsigned window_answers_sent;
int unsigned window_queues[$] = '{100};
event_type_e window_event_kinds[] = '{
    EVT_WINDOW_DEFERRED,
    EVT_WINDOW_FORCED,
    EVT_ITEM_SUSPENDED,
    EVT_RANGING_RESULT,
    EVT_RANGING_SILENT,
    EVT_RANGING_REQUEUED
};
bit [15:0] window_counters[] = '{REG_WINDOW_DEFERRED, REG_WINDOW_FORCED, REG_ITEMS_SUSPENDED};

// Pop every event with its data, and take the ones a background drain has read
task automatic window_drain_events();
  host_drain_once();
  while (host_events.size() > 0) window_events.push_back(host_events.pop_front());
endtask

function automatic int unsigned window_event_count(event_type_e kind, int id = -1);
  int unsigned count;
  count = 0;
  foreach (window_events[i]) begin
    if (window_events[i].kind == kind && (id < 0 || window_events[i].id == id)) count++;
  end
  return count;
endfunction

function automatic bit window_event_seen(event_type_e kind, int unsigned id, int unsigned data);
  foreach (window_events[i]) begin
    if (window_events[i].kind == kind && window_events[i].id == id && window_events[i].data == data)
      return 1;
  end
  return 0;
endfunction

// Collect the windows of newly settled normal maps and schedule the answers inside them
function automatic void window_collect();
  map_grant_t grant;
  window_span_t span;
  longint unsigned key;
  for (int c = 0; c < num_channels; c++) begin
    foreach (env.sinks[c].frames[f]) begin
      key = (longint'(c) << 40) | f;
      if (window_maps_seen.exists(key)) continue;
      if (!env.sinks[c].frames[f].finalized) continue;
      window_maps_seen[key] = 1;
      if (env.sinks[c].frames[f].outcome != COMMIT_NORMAL) continue;
      foreach (env.sinks[c].frames[f].normal[i]) begin
        if (env.sinks[c].frames[f].normal[i][63:60] != MAP_GRANT) continue;
        grant = map_grant_t'(env.sinks[c].frames[f].normal[i]);
        if (!grant.flags.ranging) continue;
        span.channel = c;
        span.onu = grant.onu;
        span.discovery = grant.flags.discovery;
        span.frame = f;
        span.first = absolute_word(f, grant.start_word);
        span.stop = span.first + {grant.length_high, grant.length};
        window_spans.push_back(span);
        info($sformatf(
             "windows: channel %0d %s window of onu %0d opens at word %0d of frame %0d, %0d words",
             c,
             span.discovery ? "discovery" : "ranging",
             span.onu,
             grant.start_word,
             f,
             span.stop - span.first
             ));
        foreach (window_answer_offsets[k]) begin
          if (window_answer_offsets[k] >= span.stop - span.first) continue;
          env.onus.answer(c, span.first + window_answer_offsets[k]);
          window_answers_sent++;
        end
      end
    end
  end
endfunction

// Record every window the model has planned, keyed by channel and frame, before the model
// forgets it
function automatic void window_note_plans();
  window_span_t span;
  for (int c = 0; c < num_channels; c++) begin
    foreach (model.windows[c][i]) begin
      span.channel = c;
      span.onu = model.windows[c][i].onu;
      span.discovery = model.windows[c][i].discovery;
      span.frame = model.windows[c][i].frame;
      span.first = model.windows[c][i].first_word;
      span.stop = model.windows[c][i].end_word;
      window_plans[(longint'(c) << 40) | span.frame] = span;
    end
  end
endfunction

// Check every burst footprint and actual arrival against every window seen
function automatic void window_check_spans(span_t spans[$], int unsigned channel, string what);
  longint unsigned key;
  foreach (spans[i]) begin
    if (spans[i].window) continue;
    key = (longint'(channel) << 62) | (longint'(what == "actual") << 61) | spans[i].start;
    if (window_spans_checked.exists(key)) continue;
    window_spans_checked[key] = 1;
    foreach (window_spans[w]) begin
      if (window_spans[w].channel != channel) continue;
      check(!(spans[i].start < window_spans[w].stop && window_spans[w].first < spans[i].finish),
            $sformatf(
            "channel %0d %s burst of onu %0d [%0d, %0d) lies in the window [%0d, %0d)",
            channel,
            what,
            spans[i].onu,
            spans[i].start,
            spans[i].finish,
            window_spans[w].first,
            window_spans[w].stop
            ));
    end
    if (what == "actual") window_arrivals_checked++;
  end
endfunction

// Run some frames, collecting windows, checking arrivals and draining events
task automatic window_run(int unsigned frames);
  for (int f = 0; f < frames; f++) begin
    wait_ticks(1);
    window_note_plans();
    window_collect();
    for (int c = 0; c < num_channels; c++) begin
      window_check_spans(env.receivers[c].ideal_spans, c, "footprint");
      window_check_spans(env.receivers[c].actual_spans, c, "actual");
    end
    window_drain_events();
  end
endtask

// Run until the model has built a frame, at most 40 frames
task automatic window_run_until(longint unsigned frame);
  for (int f = 0; f < 40 && model.last_built_frame() < frame; f++) window_run(1);
endtask

// First frame at or after a given one in which the model plans a window on a channel
function automatic longint unsigned window_planned_frame(int unsigned channel,
                                                         longint unsigned from);
  window_t window;
  for (longint unsigned f = from; f < from + 64; f++) begin
    model.planned_window(channel, f, window);
    if (window.valid) return f;
  end
  return 0;
endfunction

// Send requests whose deadlines leave only the occurrence of one frame in time, once the
// frame before it is sealed
task automatic window_requests_for(int unsigned queue, longint unsigned frame, int unsigned offset,
                                   int unsigned count);
  longint word_now;
  longint target;
  longint deadline_ns;
  int unsigned waited;

  // Wait for the seal of the frame before, at most 40 frames
  waited = 0;
  while (model.last_built_frame() + 1 < frame && waited < 40) begin
    window_run(1);
    waited++;
  end
  check(model.last_built_frame() + 1 == frame, $sformatf(
        "frame %0d is the first open for booking, %0d is", frame, model.last_built_frame() + 1));
  u_du.wait_safe();
  word_now = longint'(absolute_word(current_frame, word_count));
  target = longint'(absolute_word(frame, offset)) + 200;
  deadline_ns = (target - word_now) * 125_000 / longint'(FRAME_WORDS);
  info($sformatf(
       "windows: %0d requests of queue %0d due by word %0d of frame %0d",
       count,
       queue,
       offset + 200,
       frame
       ));
  for (int i = 0; i < count; i++) coop_post(queue, 20 + 10 * i, deadline_ns);
  u_du.wait_all_verdicts();
endtask

// Population beside the windows: six ONUs with assured and best-effort queues, one fixed grant
// and the fronthaul queue 100 of ONU 19
task automatic window_population();
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  for (int o = 0; o < 6; o++) begin
    add_onu(o, o % 4, channels_of(o), $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels_of(o), 2 * o), 16, (o == 0) ? 200 : 0,
              1200, 300, 900, 3000);
    add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels_of(o), 2 * o + 1), 4, 0, 1200, 0,
              600, 3000);
  end
  add_onu(19, 3, channels_of(19), $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
  coop_add_queue(100, 19, 4000, 32_000);
  window_spans = {};
  window_maps_seen.delete();
  window_spans_checked.delete();
  window_events = {};
  window_answer_offsets = {};
  window_arrivals_checked = 0;
  window_answers_sent = 0;
endtask

// Compare the window events and counters of the design with the model
task automatic window_expect_model();
  bit [31:0] data;
  wait_word(30_000);

  // Close the model's windows that ended before now, since the design reports silence at the
  // window end and the model only at the next tick
  model.close_quiet(longint'(absolute_word(current_frame, word_count)) - 100);
  window_drain_events();
  reg_read(REG_EVENT_STATUS, data);
  check(data[31:16] == 0, $sformatf("%0d events dropped", data[31:16]));
  foreach (window_events[i]) begin
    if (window_events[i].kind == EVT_RANGING_RESULT) begin
      check(model.has_event_data(EVT_RANGING_RESULT, window_events[i].id, window_events[i].data),
            $sformatf(
            "ranging result of onu %0d with data 0x%05h is one the model gave",
            window_events[i].id,
            window_events[i].data
            ));
    end
  end
  foreach (model.events[i]) begin
    if (model.events[i].kind == EVT_RANGING_RESULT) begin
      check(window_event_seen(EVT_RANGING_RESULT, model.events[i].id, model.events[i].data),
            $sformatf(
            "ranging result of onu %0d with data 0x%05h read through EVENT_DATA",
            model.events[i].id,
            model.events[i].data
            ));
    end
    if (model.events[i].kind == EVT_ITEM_SUSPENDED) begin
      check(
          window_event_seen(EVT_ITEM_SUSPENDED, model.events[i].id, model.events[i].data),
          $sformatf(
          "suspension of queue %0d on channel %0d raised", model.events[i].id, model.events[i].data
          ));
    end
  end
  foreach (window_event_kinds[k]) begin
    check(window_event_count(window_event_kinds[k]) == model.event_count(window_event_kinds[k]),
          $sformatf(
          "%0d events of type 0x%02h, model %0d",
          window_event_count(
              window_event_kinds[k]
          ),
          window_event_kinds[k],
          model.event_count(
              window_event_kinds[k]
          )
          ));
  end
  foreach (window_counters[k]) begin
    reg_read(window_counters[k], data);
    check(data == model.counter_register(window_counters[k]), $sformatf(
          "register 0x%04h reads 0x%08h, model 0x%08h",
          window_counters[k],
          data,
          model.counter_register(
              window_counters[k]
          )
          ));
  end
  check(window_arrivals_checked > 0, $sformatf(
        "%0d actual arrivals checked against %0d windows",
        window_arrivals_checked,
        window_spans.size()
        ));
endtask

// A ranging window meets the fronthaul region of every frame, is deferred three times and then
// forced, and bookings under it are refused as blocked
task automatic test_window_forced();
  longint unsigned forced_frame;
  bit [31:0] request;
  int unsigned blocked_before;

  window_population();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_periodic(c, 0, PERIODIC_FRONTHAUL, 100, 19, 20_000, 1000);
  end
  add_periodic(0, 1, PERIODIC_FIXED, 0, 0, 35_000, 200);
  reg_write(REG_DISCOVERY, {13'd0, 3'd3, 8'd0, 7'd0, 1'b0});
  reg_write(REG_RANGING_WINDOW, {16'd4000, 16'd19_000});
  start_building();
  coop_load_time();

  info("windows: ranging request for onu 5, and one for a missing channel");
  window_answer_offsets = {600};
  request = {23'd0, 1'b0, 8'd5};
  u_host.write_expect(REG_RANGING, request, model.ranging_refused(request
                      ) ? RESP_SLVERR : RESP_OKAY);
  request = {23'd0, 1'b1, 8'd5};
  u_host.write_expect(REG_RANGING, request, model.ranging_refused(request
                      ) ? RESP_SLVERR : RESP_OKAY);
  window_run(6);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(model.forced_count[c] == 1 && model.deferred_count[c] == 3, $sformatf(
          "model deferred %0d and forced %0d windows on channel %0d",
          model.deferred_count[c],
          model.forced_count[c],
          c
          ));
  end

  forced_frame = window_planned_frame(0, model.last_built_frame() + 1);
  check(forced_frame != 0, "model planned the forced window");
  info($sformatf("windows: forced window opens in frame %0d", forced_frame));

  info("windows: random bookings across the horizon");
  coop_random_requests(window_queues, 12, 20, 200);

  blocked_before = env.coop.rejected[REASON_BLOCKED];
  if (forced_frame != 0) window_requests_for(100, forced_frame, 20_000, 4);
  check(env.coop.rejected[REASON_BLOCKED] > blocked_before, $sformatf(
        "%0d requests for the occurrence under the forced window refused as blocked",
        env.coop.rejected[REASON_BLOCKED] - blocked_before
        ));

  window_run_until(forced_frame + 2);
  window_run(env.tables.map_lead + 2);
  check(window_answers_sent > 0, "onu 5 answered inside the forced window");
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(model.has_event_data(EVT_RANGING_RESULT, 5, (c << RANGING_CHANNEL_BIT) | 600), $sformatf(
          "model measured onu 5 at word 600 on channel %0d", c));
  end

  coop_drain();
  window_expect_model();
  expect_strobes();
  coop_expect_targets(1);
endtask

// Discovery with two new ONUs 77,760 words apart on the fiber, both answering in one window
task automatic test_discovery_spread();
  longint unsigned first_frame;
  window_population();

  // Give the assured queues the maximum rate and burst size that windows over two frames need
  for (int o = 0; o < 6; o++) begin
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels_of(o), 2 * o), 16, (o == 0) ? 200 : 0,
              1500, 300, (o == 0) ? 1100 : 900, 3000);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) add_periodic(c, 0, PERIODIC_FRONTHAUL, 100, 19, 4000, 800);
  add_periodic(0, 1, PERIODIC_FIXED, 0, 0, 35_000, 200);
  reg_write(REG_DISCOVERY, {13'd0, 3'd2, 8'd8, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd10_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd80_000);
  start_building();
  coop_load_time();
  window_answer_offsets = {1500, 1500 + 77_760};

  window_run(4);
  first_frame = window_planned_frame(0, model.last_built_frame() + 1);
  check(first_frame != 0, "model planned a discovery window");
  info($sformatf("windows: first discovery window opens in frame %0d", first_frame));

  info("windows: random bookings across the horizon");
  for (int f = 0; f < 4; f++) begin
    coop_random_requests(window_queues, 8, 20, 200);
    window_run(1);
  end

  window_run_until(first_frame + 3);
  window_run(env.tables.map_lead + 3);
  check(window_answers_sent >= 2 * NUM_CHANNELS, $sformatf("%0d answers sent", window_answers_sent));
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(model.has_event_data(EVT_RANGING_RESULT, 0, (c << RANGING_CHANNEL_BIT) | 1500), $sformatf(
          "model measured the near ONU on channel %0d", c));
    check(model.has_event_data(EVT_RANGING_RESULT, 0, (c << RANGING_CHANNEL_BIT) | (1500 + 77_760)
          ), $sformatf("model measured the far ONU on channel %0d", c));
    check(window_event_seen(EVT_RANGING_RESULT, 0, (c << RANGING_CHANNEL_BIT) | 1500), $sformatf(
          "near ONU measured at word 1,500 on channel %0d", c));
    check(window_event_seen(EVT_RANGING_RESULT, 0, (c << RANGING_CHANNEL_BIT) | (1500 + 77_760)),
          $sformatf("far ONU measured at word 79,260 on channel %0d", c));
  end

  coop_drain();
  window_expect_model();
  expect_strobes();
  coop_expect_targets(1);
endtask

// A fronthaul region in odd frames crosses into the next frame, where a forced discovery window
// opens at word 200 every third frame
task automatic test_window_boundary();
  longint unsigned even_frame;
  int unsigned blocked_before;
  window_population();
  add_periodic(0, 0, PERIODIC_FIXED, 0, 0, 35_000, 200);
  add_periodic(0, 1, PERIODIC_FRONTHAUL, 100, 19, 48_100, 1200, 1, 1);
  if (NUM_CHANNELS > 1) add_periodic(1, 0, PERIODIC_FRONTHAUL, 100, 19, 48_100, 1200, 1, 1);
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd3, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd200);
  reg_write(REG_DISCOVERY_LENGTH, 32'd2000);
  start_building();
  coop_load_time();
  window_answer_offsets = {};

  window_run(4);
  even_frame = 0;
  for (
      longint unsigned f = model.last_built_frame() + 1; f < model.last_built_frame() + 20; f++
  ) begin
    window_t window;
    model.planned_window(0, f, window);
    if (window.valid && f % 2 == 0) begin
      even_frame = f;
      break;
    end
  end
  check(even_frame != 0, "model planned a window after a crossing occurrence");
  info($sformatf("windows: window after the crossing occurrence opens in frame %0d", even_frame));

  info("windows: random bookings across the horizon");
  for (int f = 0; f < 3; f++) begin
    coop_random_requests(window_queues, 8, 20, 300);
    window_run(1);
  end

  blocked_before = env.coop.rejected[REASON_BLOCKED];
  if (even_frame != 0) window_requests_for(100, even_frame - 1, 48_100, 3);
  check(env.coop.rejected[REASON_BLOCKED] > blocked_before, $sformatf(
        "%0d requests for the crossing occurrence refused as blocked",
        env.coop.rejected[REASON_BLOCKED] - blocked_before
        ));

  window_run_until(even_frame + 4);
  window_run(env.tables.map_lead + 2);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(model.suspended_count[c] > 0, $sformatf(
          "model suspended %0d occurrences on channel %0d", model.suspended_count[c], c));
  end

  coop_drain();
  window_expect_model();
  expect_strobes();
  coop_expect_targets(1);
endtask

// Receiver slots behind the longest discovery window the capacity check allows, with the map lead
// at 8 and the maps after the window at the slot budget. The window covers four frames from word
// 40,000, so it touches five frames while the maps of the eight frames after it are loaded.
task automatic test_window_slots();
  localparam int unsigned ONUS = 64;
  localparam int unsigned QUEUES_PER_ONU = NUM_QUEUES / ONUS;
  localparam int unsigned OFFSET = 40_000;
  localparam int unsigned LENGTH = 4 * WORDS_PER_FRAME;
  localparam int unsigned PERIOD = 8;
  localparam int unsigned SLOT_LIMIT = MAX_GRANTS;
  bit [1:0] channels;
  int unsigned queue;
  longint unsigned window_frame;
  int unsigned full_maps;

  // Backlogged queues without assured or fixed words, which the capacity check of a window of
  // four frames every eighth frame requires
  setup_profiles();
  reg_write(REG_MAP_LEAD, 32'(MAX_LEAD));
  reg_write(REG_ROUND_LIMIT, 32'd8);
  reg_write(REG_QUANTUM, 32'd1);
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});
  for (int o = 0; o < ONUS; o++) begin
    channels = (NUM_CHANNELS == 1 || o % 2 == 0) ? 2'b01 : 2'b10;
    add_random_onu(o, o % 4, channels);
    for (int k = 0; k < QUEUES_PER_ONU; k++) begin
      queue = QUEUES_PER_ONU * o + k;
      add_queue(queue, o, (k % 2 == 0) ? TIER_NON_ASSURED : TIER_BEST_EFFORT, policy_of(
                channels, queue), 1, 0, 512, 0, 64, 0, 1);
    end
  end
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'(PERIOD), 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, OFFSET);
  reg_write(REG_DISCOVERY_LENGTH, LENGTH);
  check(model.window_capacity_ok(), "model takes four-frame windows every eighth frame");
  commit();
  set_enable(1);
  start_host_drain();

  // Run through the first window and the eight maps behind it
  window_run(env.tables.map_lead + 2);
  window_frame = window_planned_frame(0, model.last_built_frame() + 1);
  check(window_frame != 0, "model planned a discovery window");
  info($sformatf("window_slots: window opens in frame %0d, lead %0d", window_frame,
                 env.tables.map_lead));
  window_run_until(window_frame + 4 + env.tables.map_lead);
  while (current_frame < window_frame + 6) window_run(1);

  // Count the maps loaded behind the window that hold the slot budget
  full_maps = 0;
  for (longint unsigned f = window_frame + 5; f <= window_frame + 4 + env.tables.map_lead; f++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) if (grant_records(c, f) == SLOT_LIMIT) full_maps++;
  end
  check(full_maps > 0, $sformatf(
        "%0d maps behind the window hold %0d grant records", full_maps, SLOT_LIMIT));

  window_expect_model();
  expect_strobes();
endtask
