// Ranging and quiet-window tests

// ---------------------------------------------------------------------------
// Helpers on the window lists of the quiet-window tests
// ---------------------------------------------------------------------------

// Windows of one channel and kind in start order, of one ONU when onu is not negative
function automatic void ranging_list(int unsigned channel, bit discovery, int onu,
                                     output window_span_t list[$]);
  int position;
  list = {};
  foreach (window_spans[i]) begin
    if (window_spans[i].channel != channel || window_spans[i].discovery != discovery) continue;
    if (onu >= 0 && window_spans[i].onu != onu) continue;
    position = list.size();
    while (position > 0 && list[position-1].first > window_spans[i].first) position--;
    list.insert(position, window_spans[i]);
  end
endfunction

// Windows the model planned on one channel and kind in frame order, of one ONU when onu is not
// negative
function automatic void ranging_plan_list(int unsigned channel, bit discovery, int onu,
                                          output window_span_t list[$]);
  window_note_plans();
  list = {};
  foreach (window_plans[key]) begin
    if (window_plans[key].channel != channel || window_plans[key].discovery != discovery) continue;
    if (onu >= 0 && window_plans[key].onu != onu) continue;
    list.push_back(window_plans[key]);
  end
endfunction

// First frame after a given one that the model planned a window of one kind into, or 0
function automatic longint unsigned ranging_next_plan(int unsigned channel, bit discovery,
                                                      longint unsigned after);
  window_span_t plans[$];
  ranging_plan_list(channel, discovery, -1, plans);
  foreach (plans[i]) if (plans[i].frame > after) return plans[i].frame;
  return 0;
endfunction

// Check that a sent window is the one the model planned into its frame
function automatic void ranging_expect_plan(window_span_t span);
  longint unsigned key;
  key = (longint'(span.channel) << 40) | span.frame;
  check(window_plans.exists(key
        ) && window_plans[key].discovery == span.discovery && window_plans[key].onu == span.onu &&
            window_plans[key].first == span.first && window_plans[key].stop == span.stop,
        $sformatf(
        "channel %0d %s window of onu %0d in frame %0d is the one the model planned",
        span.channel,
        span.discovery ? "discovery" : "ranging",
        span.onu,
        span.frame
        ));
endfunction

// Check that each directed window of a channel keeps four free frames from the windows beside it
function automatic void ranging_check_spacing(int unsigned channel);
  window_span_t list[$];
  window_span_t directed[$];
  longint unsigned last_frame;
  int position;
  ranging_list(channel, 1, -1, list);
  ranging_list(channel, 0, -1, directed);
  foreach (directed[i]) begin
    position = list.size();
    while (position > 0 && list[position-1].first > directed[i].first) position--;
    list.insert(position, directed[i]);
  end
  for (int i = 1; i < list.size(); i++) begin
    last_frame = (list[i-1].stop - 1) / FRAME_WORDS;
    check(list[i].first >= list[i-1].stop, $sformatf(
          "channel %0d window of frame %0d starts after the window of frame %0d ends",
          channel,
          list[i].frame,
          list[i-1].frame
          ));
    if (list[i].discovery && list[i-1].discovery) continue;
    check(list[i].frame >= last_frame + 5, $sformatf(
          "channel %0d window of frame %0d keeps four free frames after frame %0d",
          channel,
          list[i].frame,
          last_frame
          ));
  end
endfunction

function automatic int unsigned ranging_count(int unsigned channel, bit discovery, int onu = -1);
  window_span_t list[$];
  ranging_list(channel, discovery, onu, list);
  return list.size();
endfunction

// Wait until a channel holds a number of windows of one kind, for at most a number of ticks
task automatic ranging_wait_windows(int unsigned channel, bit discovery, int onu,
                                    int unsigned count, int unsigned ticks);
  int unsigned waited;
  waited = 0;
  while (ranging_count(
      channel, discovery, onu
  ) < count && waited < ticks) begin
    window_run(1);
    waited++;
  end
  check(ranging_count(channel, discovery, onu) >= count, $sformatf(
        "channel %0d has %0d %s windows%s within %0d ticks, %0d expected",
        channel,
        ranging_count(
            channel, discovery, onu
        ),
        discovery ? "discovery" : "ranging",
        (onu >= 0) ? $sformatf(
            " of onu %0d", onu
        ) : "",
        ticks,
        count
        ));
endtask

// Run until the receiver reaches a frame
task automatic ranging_run_to(longint unsigned frame);
  while (current_frame < frame) window_run(1);
endtask

function automatic bit [31:0] ranging_discovery_word(bit enable, int unsigned period,
                                                     int unsigned max_deferral);
  return {13'd0, 3'(max_deferral), 8'(period), 7'd0, enable};
endfunction

// Write a RANGING request and expect the model's response, which must be the one given
task automatic ranging_request(int unsigned onu, int unsigned channel, bit refused);
  bit [31:0] request;
  request = {23'd0, 1'(channel), 8'(onu)};
  check(model.ranging_refused(request) == refused, $sformatf(
        "model %s the request for onu %0d on channel %0d",
        model.ranging_refused(
            request
        ) ? "refuses" : "accepts",
        onu,
        channel
        ));
  u_host.write_expect(REG_RANGING, request, model.ranging_refused(request
                      ) ? RESP_SLVERR : RESP_OKAY);
endtask

// Check that no fallback map carried a quiet window
function automatic void ranging_check_fallbacks();
  map_grant_t grant;
  int unsigned fallbacks;
  bit clean;
  fallbacks = 0;
  clean = 1;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    foreach (env.sinks[c].frames[f]) begin
      if (!env.sinks[c].frames[f].finalized) continue;
      if (env.sinks[c].frames[f].outcome != COMMIT_FALLBACK) continue;
      fallbacks++;
      foreach (env.sinks[c].frames[f].fallback[i]) begin
        if (env.sinks[c].frames[f].fallback[i][63:60] != MAP_GRANT) continue;
        grant = map_grant_t'(env.sinks[c].frames[f].fallback[i]);
        if (grant.flags.ranging) clean = 0;
      end
    end
  end
  check(fallbacks > 0 && clean, $sformatf("%0d fallback maps, none with a quiet window", fallbacks
        ));
endfunction

// Check that every closed directed window gave the result of its answer, or its silence
task automatic ranging_expect_windows(int answer_offset);
  int unsigned closed;
  int unsigned data;
  closed = 0;
  foreach (window_spans[i]) begin
    if (window_spans[i].discovery) continue;
    if (window_spans[i].stop / FRAME_WORDS + 2 > current_frame) continue;
    closed++;
    data = window_spans[i].channel << RANGING_CHANNEL_BIT;
    if (answer_offset >= 0) begin
      data |= answer_offset;
      check(window_event_seen(EVT_RANGING_RESULT, window_spans[i].onu, data), $sformatf(
            "EVT_RANGING_RESULT of onu %0d with data 0x%05h", window_spans[i].onu, data));
    end else begin
      check(window_event_seen(EVT_RANGING_SILENT, window_spans[i].onu, data), $sformatf(
            "EVT_RANGING_SILENT of onu %0d with data 0x%05h", window_spans[i].onu, data));
    end
  end
  check(closed > 0, $sformatf("%0d directed windows closed", closed));
endtask

// Request a commit whose capacity check the model must judge as given
task automatic ranging_commit(bit fits);
  check(model.window_capacity_ok() == fits, $sformatf(
        "model judges the discovery windows to %0s the capacity", fits ? "fit" : "exceed"));
  commit(model.window_capacity_ok() ? COMMIT_OK : COMMIT_WINDOW_CAPACITY);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A directed request whose map falls back, and one whose map is lost, are planned again
task automatic test_ranging_requeue();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned LENGTH = 2_000;
  localparam int unsigned ANSWER = 150;
  longint unsigned fallback_frame;
  longint unsigned lost_frame;
  longint unsigned last_frame;
  int unsigned waited;
  window_span_t list[$];
  window_span_t plans[$];

  setup_basic();
  reg_write(REG_MAP_DEADLINE, 32'd30_000);
  reg_write(REG_RANGING_WINDOW, {16'(LENGTH), 16'(OFFSET)});
  window_answer_offsets = {ANSWER};
  start_building();
  window_run(env.tables.map_lead + 3);

  // Plan the first request at the next build and stall the framer on its map
  info("ranging_requeue: request of onu 2 planned into a map that falls back");
  ranging_request(2, 0, 0);
  if (NUM_CHANNELS > 1) ranging_request(5, 1, 0);
  fallback_frame = latest_build() + 1 + BOOKING_HORIZON;
  env.sinks[0].ready_mode = READY_STALL;
  env.sinks[0].stall_frame = fallback_frame;
  env.sinks[0].stall_cycles = 45_000;
  env.sinks[0].stall_armed = 1;
  window_run(3);
  ranging_plan_list(0, 0, 2, plans);
  check(plans.size() == 1 && plans[0].frame == fallback_frame, $sformatf(
        "model planned the request of onu 2 into frame %0d", fallback_frame));

  // Take the frame of the second window from the model, which keeps it four free frames after
  // the first
  info("ranging_requeue: request of onu 3 planned into a map that is lost");
  ranging_request(3, 0, 0);
  waited = 0;
  ranging_plan_list(0, 0, 3, plans);
  while (plans.size() == 0 && waited < 16) begin
    window_run(1);
    waited++;
    ranging_plan_list(0, 0, 3, plans);
  end
  check(plans.size() == 1, "model planned the request of onu 3");
  if (plans.size() == 0) return;
  lost_frame = plans[0].frame;
  info($sformatf("ranging_requeue: model planned onu 3 into frame %0d", lost_frame));

  // Arm the second stall once the first map has settled
  while (latest_settled() < fallback_frame && current_frame < fallback_frame) window_run(1);
  check(!env.sinks[0].stall_armed, $sformatf(
        "framer stalled on the map of frame %0d", fallback_frame));
  check(env.sinks[0].state(fallback_frame).outcome == COMMIT_FALLBACK, $sformatf(
        "frame %0d committed as a fallback", fallback_frame));
  check(window_event_count(EVT_MAP_FALLBACK, 0) == 1, "EVT_MAP_FALLBACK raised once");
  check(window_event_count(EVT_RANGING_REQUEUED, 2) == 1, "EVT_RANGING_REQUEUED raised for onu 2");
  env.sinks[0].stall_frame  = lost_frame;
  env.sinks[0].stall_cycles = 80_000;
  env.sinks[0].stall_armed  = 1;
  while (latest_settled() < lost_frame && current_frame < lost_frame) window_run(1);
  window_run(1);
  check(env.sinks[0].state(lost_frame).outcome == COMMIT_LOST, $sformatf(
        "frame %0d lost", lost_frame));
  check(window_event_count(EVT_MAP_LOST, 0) == 1, "EVT_MAP_LOST raised once");
  check(window_event_count(EVT_RANGING_REQUEUED, 3) == 1, "EVT_RANGING_REQUEUED raised for onu 3");

  // Expect each request sent once, in the frame the model planned it into last
  info("ranging_requeue: both requests planned again, sent and measured");
  ranging_wait_windows(0, 0, 2, 1, 2 * BOOKING_HORIZON + 8);
  ranging_wait_windows(0, 0, 3, 1, 2 * BOOKING_HORIZON + 8);
  ranging_list(0, 0, -1, list);
  foreach (list[i]) begin
    ranging_plan_list(0, 0, list[i].onu, plans);
    ranging_expect_plan(list[i]);
    check(plans.size() == 2 && list[i].frame == plans[1].frame, $sformatf(
          "window of onu %0d in frame %0d, the second frame the model planned it into",
          list[i].onu,
          list[i].frame
          ));
    check(list[i].frame > ((list[i].onu == 3) ? lost_frame : fallback_frame), $sformatf(
          "window of onu %0d in frame %0d, after the fallback of %0d and the loss of %0d",
          list[i].onu,
          list[i].frame,
          fallback_frame,
          lost_frame
          ));
  end
  check(ranging_count(0, 0, 2) == 1 && ranging_count(0, 0, 3) == 1,
        "each request sent in exactly one committed window");
  if (NUM_CHANNELS > 1) check(ranging_count(1, 0, 5) == 1, "channel 1 window of onu 5 sent once");
  ranging_check_spacing(0);
  last_frame = 0;
  foreach (list[i]) begin
    if (list[i].stop / FRAME_WORDS > last_frame) last_frame = list[i].stop / FRAME_WORDS;
  end
  ranging_run_to(last_frame + 2);
  ranging_expect_windows(ANSWER);
  check(window_event_count(EVT_RANGING_REQUEUED) == 2, "EVT_RANGING_REQUEUED raised twice in all");

  ranging_check_fallbacks();
  window_expect_model();
  expect_outcomes(10 * NUM_CHANNELS, 1, 1);
  expect_strobes();
endtask

// Sixteen requests fill a channel's queue, planned requests hold their places until their maps
// commit, and writes are accepted again as the queue drains
task automatic test_ranging_queue();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned LENGTH = 2_000;
  int unsigned requested[$];
  window_span_t list[$];
  window_span_t plans[$];
  bit in_order;
  int unsigned waited;

  setup_basic();
  start_host_drain();
  reg_write(REG_RANGING_WINDOW, {16'(LENGTH), 16'(OFFSET)});

  info("ranging_queue: sixteen requests fill the queue of channel 0, the seventeenth is refused");
  for (int i = 0; i < RANGING_QUEUE_DEPTH; i++) begin
    ranging_request(i % 8, 0, 0);
    requested.push_back(i % 8);
  end
  ranging_request(7, 0, 1);
  if (NUM_CHANNELS == 1) begin
    info("ranging_queue: a request for channel 1 in the single build is refused");
    ranging_request(3, 1, 1);
  end else begin
    info("ranging_queue: channel 1 keeps a queue of its own");
    ranging_request(3, 1, 0);
  end

  start_building();
  window_run(3);
  info("ranging_queue: planned requests stay queued until their maps commit");
  ranging_request(6, 0, 1);

  // One place frees when the first window's map commits, and the new request goes last
  ranging_wait_windows(0, 0, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  info("ranging_queue: the first committed window frees one place");
  ranging_request(5, 0, 0);
  requested.push_back(5);
  ranging_request(4, 0, 1);

  // Check the windows follow the requests in order, each in the frame the model planned it into
  ranging_wait_windows(0, 0, -1, RANGING_QUEUE_DEPTH + 1, 5 * (RANGING_QUEUE_DEPTH + 1) + 8);
  ranging_list(0, 0, -1, list);
  ranging_plan_list(0, 0, -1, plans);
  in_order = (list.size() == requested.size());
  foreach (list[i]) begin
    if (i < requested.size() && list[i].onu != requested[i]) in_order = 0;
    ranging_expect_plan(list[i]);
    check(list[i].first % FRAME_WORDS == OFFSET && list[i].stop - list[i].first == LENGTH,
          $sformatf(
          "window of frame %0d at word %0d, %0d words",
          list[i].frame,
          list[i].first % FRAME_WORDS,
          list[i].stop - list[i].first
          ));
  end
  check(in_order, $sformatf(
        "%0d windows follow the %0d requests in order", list.size(), requested.size()));
  check(plans.size() == requested.size(), $sformatf(
        "model planned %0d windows for the %0d requests", plans.size(), requested.size()));
  ranging_check_spacing(0);
  if (NUM_CHANNELS > 1) check(ranging_count(1, 0, 3) == 1, "channel 1 window of onu 3 sent");

  // Wait for the last request to leave the queue, which then takes sixteen again
  waited = 0;
  while (model.ranging_waiting(
      0
  ) != 0 && waited < 8) begin
    window_run(1);
    waited++;
  end
  check(model.ranging_waiting(0) == 0, $sformatf(
        "model queue of channel 0 holds %0d requests", model.ranging_waiting(0)));
  info("ranging_queue: the drained queue takes sixteen requests again");
  window_run(1);
  for (int i = 0; i < RANGING_QUEUE_DEPTH; i++) ranging_request(i % 8, 0, 0);
  ranging_request(0, 0, 1);
  window_run(2);
  ranging_expect_windows(-1);

  window_expect_model();
  expect_outcomes(30 * NUM_CHANNELS);
  expect_strobes();
endtask

// A planned request loses its mark when building is disabled for a tick and enabled again, and
// is planned again by the first build of the new count. With +reenable_lower_lead the lead drops
// from 4 to 2 in that tick, so the first build keeps the count and the marks and windows stay.
task automatic test_ranging_reenable();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned LENGTH = 2_000;
  localparam int unsigned ANSWER = 150;
  longint unsigned planned_frame[TB_CHANNELS];
  longint unsigned window_frame[TB_CHANNELS];
  longint unsigned restart_build;
  longint unsigned last_build;
  int unsigned requeued;
  bit lower_lead;
  window_span_t list[$];

  lower_lead = $test$plusargs("reenable_lower_lead");
  setup_basic();
  reg_write(REG_RANGING_WINDOW, {16'(LENGTH), 16'(OFFSET)});
  window_answer_offsets = {ANSWER};
  start_building();
  window_run(env.tables.map_lead + 2);

  // Plan one request per channel at the next build
  info("ranging_reenable: one request per channel planned 16 frames ahead");
  for (int c = 0; c < NUM_CHANNELS; c++) ranging_request(2 + c, c, 0);
  window_run(1);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    planned_frame[c] = window_planned_frame(c, model.last_built_frame() + 1);
    check(planned_frame[c] == model.last_built_frame() + BOOKING_HORIZON, $sformatf(
          "model planned the request of channel %0d into frame %0d", c, planned_frame[c]));
  end

  // Skip one tick, and lower the lead in it when asked
  info($sformatf(
       "ranging_reenable: building disabled for one tick%s and enabled again",
       lower_lead ? ", the lead lowered from 4 to 2," : ""
       ));
  last_build = model.last_built_frame();
  set_enable(0);
  wait_ticks(1);
  if (lower_lead) reg_write(REG_MAP_LEAD, 32'd2);
  set_enable(1);
  window_run(1);
  restart_build = model.last_built_frame();

  // Keep every mark and window when the build goes on from the last frame built
  if (lower_lead) begin
    check(restart_build == last_build + 1, $sformatf(
          "first build after the lead drop builds frame %0d, the frame after the last one built %0d",
          restart_build,
          last_build
          ));
    window_frame = planned_frame;
    requeued = 0;
  end else begin
    // Restart the count otherwise, which clears every mark and plans the requests again
    check(restart_build == current_frame + env.tables.map_lead, $sformatf(
          "first build after the enable builds frame %0d in receiver frame %0d",
          restart_build,
          current_frame
          ));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      window_frame[c] = window_planned_frame(c, restart_build);
      check(window_frame[c] == restart_build + BOOKING_HORIZON, $sformatf(
            "model planned the request of channel %0d again into frame %0d, the first build of the new count plans %0d",
            c,
            window_frame[c],
            restart_build + BOOKING_HORIZON
            ));
    end
    requeued = 1;
  end
  check(
      model.event_count(EVT_RANGING_REQUEUED) == requeued * NUM_CHANNELS, $sformatf(
      "model returned %0d planned requests to their queues", model.event_count(EVT_RANGING_REQUEUED)
      ));

  // Expect one window per request, in the frame planned for it last, and its result
  ranging_run_to(window_frame[0] + 3);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    ranging_list(c, 0, -1, list);
    check(list.size() == 1 && list[0].onu == 2 + c && list[0].frame == window_frame[c], $sformatf(
          "channel %0d sent %0d ranging windows, the first in frame %0d, one expected in frame %0d",
          c,
          list.size(),
          (list.size() > 0) ? list[0].frame : 0,
          window_frame[c]
          ));
    check(window_event_count(EVT_RANGING_REQUEUED, 2 + c) == requeued, $sformatf(
          "EVT_RANGING_REQUEUED raised %0d times for onu %0d", requeued, 2 + c));
  end
  ranging_expect_windows(ANSWER);

  window_expect_model();
  expect_strobes();
endtask

// Directed windows between discovery windows, a commit during a window, and discovery disabled
// under planned windows
task automatic test_window_sequence();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned MOVED_OFFSET = 25_000;
  localparam int unsigned LENGTH = 2 * WORDS_PER_FRAME;
  localparam int unsigned PERIOD = 8;
  longint unsigned first;
  longint unsigned open_frame;
  longint unsigned stop_frame;
  longint unsigned next_frame;
  window_span_t list[$];
  window_span_t plans[$];
  window_span_t directed[$];
  longint unsigned moved_from;
  longint unsigned stopped_from;
  int unsigned between;

  setup_basic();

  // Give the assured queues of ONUs 4 to 7 the maximum rate and burst size that windows over three
  // frames need
  for (int o = 4; o < 8; o++) begin
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels_of(o), 2 * o), 16, 0, 2100, 300, 1200,
              3000);
  end
  reg_write(REG_DISCOVERY_WINDOW, OFFSET);
  reg_write(REG_DISCOVERY_LENGTH, LENGTH);
  reg_write(REG_RANGING_WINDOW, {16'(WORDS_PER_FRAME), 16'(OFFSET)});

  // A window of two frames every second frame covers every word, and the check counts five of
  // them in an 8-frame span
  info("window_sequence: two-frame windows every second frame fail the capacity check");
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 2, 0));
  ranging_commit(0);

  // The two directed windows wait four free frames after each discovery window, and a discovery
  // window that is due goes first
  info("window_sequence: discovery every eighth frame with two directed windows between");
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, PERIOD, 0));
  ranging_request(1, 0, 0);
  ranging_request(5, 0, 0);
  ranging_commit(1);
  set_enable(1);
  ranging_wait_windows(0, 1, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  ranging_list(0, 1, -1, list);
  if (list.size() == 0) return;
  first = list[0].frame;
  ranging_wait_windows(0, 0, -1, 2, 4 * PERIOD);
  ranging_list(0, 0, -1, directed);
  ranging_plan_list(0, 0, -1, plans);
  check(
      directed.size() == 2 && plans.size() == 2, $sformatf(
      "%0d directed windows sent, the model planned %0d, 2 expected", directed.size(), plans.size()
      ));
  if (directed.size() == 2) begin
    check(directed[0].onu == 1 && directed[1].onu == 5, "directed windows in request order");
    check(directed[0].frame > first, $sformatf(
          "directed windows in frames %0d and %0d, after the discovery window of frame %0d",
          directed[0].frame,
          directed[1].frame,
          first
          ));
  end
  foreach (directed[i]) ranging_expect_plan(directed[i]);
  ranging_check_spacing(0);

  // Commit a new offset while the next discovery window is open at the receiver. The builds of
  // E - 16 on plan their windows with the committed registers, so the windows move from frame E.
  open_frame = ranging_next_plan(0, 1, current_frame);
  check(open_frame != 0, $sformatf("model planned a discovery window after frame %0d", current_frame
        ));
  ranging_run_to(open_frame + 1);
  info($sformatf(
       "window_sequence: a commit during the window of frame %0d moves the windows of E and later",
       open_frame
       ));
  reg_write(REG_DISCOVERY_WINDOW, MOVED_OFFSET);
  ranging_commit(1);
  check(
      current_frame == open_frame + 2, $sformatf(
      "commit requested in the window of frame %0d accepted in frame %0d", open_frame, current_frame
      ));
  moved_from = model.commit_frame();

  // Run the frames up to the swap window by window, so that every plan is recorded
  while (model.commit_pending() && current_frame < moved_from) window_run(1);
  wait_commit_done();

  // Disable discovery while the next discovery window is open
  stop_frame = ranging_next_plan(0, 1, current_frame);
  check(stop_frame != 0, $sformatf("model planned a discovery window after frame %0d", current_frame
        ));
  ranging_run_to(stop_frame + 1);
  info($sformatf("window_sequence: discovery disabled under the window of frame %0d", stop_frame));
  reg_write(REG_DISCOVERY, ranging_discovery_word(0, PERIOD, 0));
  ranging_commit(1);
  stopped_from = model.commit_frame();
  info($sformatf(
       "window_sequence: windows move from frame %0d and stop from frame %0d",
       moved_from,
       stopped_from
       ));

  // Run past the frame that the cadence would have given after the last planned window
  ranging_plan_list(0, 1, -1, plans);
  next_frame = plans[plans.size()-1].frame + PERIOD;
  if (next_frame < stopped_from) next_frame = stopped_from;
  ranging_run_to(next_frame + 2);
  ranging_plan_list(0, 1, -1, plans);

  // Expect the model's discovery windows, every eighth frame unless a directed window lies between
  ranging_list(0, 1, -1, list);
  check(list.size() == plans.size() && list.size() >= 3, $sformatf(
        "%0d discovery windows on channel 0, the model planned %0d", list.size(), plans.size()));
  foreach (list[i]) begin
    ranging_expect_plan(list[i]);
    check(list[i].frame < stopped_from, $sformatf(
          "discovery window %0d in frame %0d, before the stop from frame %0d",
          i,
          list[i].frame,
          stopped_from
          ));
    check(list[i].first % FRAME_WORDS == ((list[i].frame >= moved_from) ? MOVED_OFFSET : OFFSET),
          $sformatf(
          "discovery window of frame %0d at word %0d", list[i].frame, list[i].first % FRAME_WORDS));
    if (i == 0) continue;
    between = 0;
    foreach (directed[d]) begin
      if (directed[d].frame > list[i-1].frame && directed[d].frame < list[i].frame) between++;
    end
    if (between == 0) begin
      check(list[i].frame == list[i-1].frame + PERIOD, $sformatf(
            "discovery window %0d in frame %0d, expected %0d",
            i,
            list[i].frame,
            list[i-1].frame + PERIOD
            ));
    end
  end
  if (NUM_CHANNELS > 1) begin
    ranging_plan_list(1, 1, -1, plans);
    check(ranging_count(1, 1) == plans.size(), $sformatf(
          "%0d discovery windows on channel 1, the model planned %0d",
          ranging_count(
              1, 1
          ),
          plans.size()
          ));
    ranging_check_spacing(1);
  end
  ranging_check_spacing(0);
  ranging_expect_windows(-1);

  window_expect_model();
  expect_outcomes(30 * NUM_CHANNELS);
  expect_strobes();
endtask
