// Ranging and quiet-window tests

// Quiet window of a committed map, in absolute receiver words
typedef struct {
  int unsigned channel;
  longint unsigned frame;
  longint unsigned start;
  longint unsigned finish;
  int unsigned onu;
  bit discovery;
} ranging_window_t;

// Answer injected into a directed window, with the measurement it must give
typedef struct {
  int unsigned channel;
  int unsigned onu;
  int unsigned offset;
  longint unsigned finish;
} ranging_answer_t;

localparam int unsigned RANGING_CHANNEL_BIT = 19;

ranging_window_t ranging_windows[$];
bit ranging_frames_scanned[longint unsigned];
bit ranging_spans_checked[longint unsigned];
int unsigned ranging_answer_offset[int unsigned];
ranging_answer_t ranging_answers[$];
bit [7:0] ranging_event_types[$];
bit [15:0] ranging_event_ids[$];
bit [19:0] ranging_event_data[$];
int unsigned ranging_arrivals_checked;
int unsigned ranging_footprints_checked;

// ---------------------------------------------------------------------------
// Window monitor
// ---------------------------------------------------------------------------

// Note one window and answer it when its ONU has an answer offset
function automatic void ranging_add_window(int unsigned channel, longint unsigned frame,
                                           map_grant_t grant);
  ranging_window_t window;
  ranging_answer_t answer;
  window.channel = channel;
  window.frame = frame;
  window.start = absolute_word(frame, grant.start_word);
  window.finish = window.start + 64'({grant.length_high, grant.length});
  window.onu = grant.onu;
  window.discovery = grant.flags.discovery;
  ranging_windows.push_back(window);
  info($sformatf(
       "window: channel %0d frame %0d %s onu %0d, word %0d, %0d words",
       channel,
       frame,
       window.discovery ? "discovery" : "ranging",
       window.onu,
       grant.start_word,
       window.finish - window.start
       ));
  check(grant.queue == 0, $sformatf("window of frame %0d has queue 0", frame));
  check(!window.discovery || grant.onu == 0, $sformatf(
        "discovery window of frame %0d has onu 0", frame));
  if (window.discovery || !ranging_answer_offset.exists(window.onu)) return;

  // Answer inside the window, where an ONU with a known EqD lands
  answer.channel = channel;
  answer.onu = window.onu;
  answer.offset = ranging_answer_offset[window.onu];
  answer.finish = window.finish;
  ranging_answers.push_back(answer);
  env.onus.answer(channel, window.start + answer.offset);
  info($sformatf(
       "window: onu %0d answers %0d words into its window of frame %0d",
       answer.onu,
       answer.offset,
       frame
       ));
endfunction

// Check that a fallback map carries no quiet window
function automatic void ranging_check_fallback(int unsigned channel, longint unsigned frame,
                                               bit [63:0] records[$]);
  map_grant_t grant;
  bit clean;
  clean = 1;
  foreach (records[i]) begin
    if (records[i][63:60] != MAP_GRANT) continue;
    grant = map_grant_t'(records[i]);
    if (grant.flags.ranging) clean = 0;
  end
  check(clean, $sformatf("channel %0d fallback of frame %0d carries no quiet window", channel, frame
        ));
endfunction

// Collect the quiet windows of maps settled since the last call
function automatic void ranging_collect_windows();
  elw_tb_map_sink sink;
  elw_tb_frame_maps maps;
  map_grant_t grant;
  longint unsigned key;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    sink = env.sinks[c];
    foreach (sink.frames[f]) begin
      maps = sink.frames[f];
      key  = (longint'(c) << 40) | f;
      if (!maps.finalized || ranging_frames_scanned.exists(key)) continue;
      ranging_frames_scanned[key] = 1;
      if (maps.outcome == COMMIT_FALLBACK) ranging_check_fallback(c, f, maps.fallback);
      if (maps.outcome != COMMIT_NORMAL) continue;
      foreach (maps.normal[i]) begin
        if (maps.normal[i][63:60] != MAP_GRANT) continue;
        grant = map_grant_t'(maps.normal[i]);
        if (grant.flags.ranging) ranging_add_window(c, f, grant);
      end
    end
  end
endfunction

// Check spans whose own and next maps have settled against every window of their channel
function automatic void ranging_check_spans(int unsigned channel, span_t spans[$],
                                            longint unsigned settled, bit footprint);
  longint unsigned key;
  bit clear;
  foreach (spans[i]) begin
    if (spans[i].window || spans[i].frame + 1 > settled) continue;
    key = (longint'(footprint) << 62) | (longint'(channel) << 61) | spans[i].start;
    if (ranging_spans_checked.exists(key)) continue;
    ranging_spans_checked[key] = 1;
    clear = 1;
    foreach (ranging_windows[w]) begin
      if (ranging_windows[w].channel != channel) continue;
      if (spans[i].start < ranging_windows[w].finish &&
          ranging_windows[w].start < spans[i].finish) begin
        clear = 0;
        check(0, $sformatf(
              "channel %0d %s of onu %0d, frame %0d, [%0d, %0d) meets the window of frame %0d [%0d, %0d)",
              channel,
              footprint ? "footprint" : "arrival",
              spans[i].onu,
              spans[i].frame,
              spans[i].start,
              spans[i].finish,
              ranging_windows[w].frame,
              ranging_windows[w].start,
              ranging_windows[w].finish
              ));
        break;
      end
    end
    if (clear) check(1, "");
    if (footprint) ranging_footprints_checked++;
    else ranging_arrivals_checked++;
  end
endfunction

// Collect windows and check arrivals after every tick, alongside the test
task automatic ranging_start_monitor();
  fork
    forever begin
      wait_ticks(1);
      ranging_collect_windows();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        ranging_check_spans(c, env.receivers[c].actual_spans, latest_settled(), 0);
        ranging_check_spans(c, env.receivers[c].ideal_spans, latest_settled(), 1);
      end
    end
  join_none
endtask

// ---------------------------------------------------------------------------
// Events and registers
// ---------------------------------------------------------------------------

// Pop every event, with its data where the type carries any
task automatic ranging_drain_events();
  bit [31:0] event_word;
  bit [31:0] data;
  for (int i = 0; i < 200; i++) begin
    reg_read(REG_EVENT_LO, event_word);
    if (!event_word[31]) break;
    data = '0;
    if (event_word[23:16] inside {EVT_ITEM_SUSPENDED, EVT_RANGING_RESULT, EVT_RANGING_SILENT}) begin
      reg_read(REG_EVENT_DATA, data);
    end
    ranging_event_types.push_back(event_word[23:16]);
    ranging_event_ids.push_back(event_word[15:0]);
    ranging_event_data.push_back(data[19:0]);
  end
endtask

// Wait for frame ticks, draining events after each so the FIFO never fills
task automatic ranging_wait_ticks(int unsigned count);
  repeat (count) begin
    wait_ticks(1);
    ranging_drain_events();
  end
endtask

// Wait until the receiver reaches a frame
task automatic ranging_wait_frame(longint unsigned frame);
  while (current_frame < frame) ranging_wait_ticks(1);
endtask

function automatic int unsigned ranging_events(event_type_e kind, int id = -1, int data = -1);
  int unsigned count;
  count = 0;
  foreach (ranging_event_types[i]) begin
    if (ranging_event_types[i] != kind) continue;
    if (id >= 0 && ranging_event_ids[i] != id) continue;
    if (data >= 0 && ranging_event_data[i] != data) continue;
    count++;
  end
  return count;
endfunction

function automatic bit [31:0] ranging_discovery_word(bit enable, int unsigned period,
                                                     int unsigned max_deferral);
  return {13'd0, 3'(max_deferral), 8'(period), 7'd0, enable};
endfunction

task automatic ranging_request(int unsigned onu, int unsigned channel, bit [1:0] expected);
  u_host.write_expect(REG_RANGING, {23'd0, 1'(channel), 8'(onu)}, expected);
endtask

// ---------------------------------------------------------------------------
// Window lists
// ---------------------------------------------------------------------------

// Windows of one channel in start order, of one kind and optionally one ONU
function automatic void ranging_list(int unsigned channel, bit discovery, int onu,
                                     output ranging_window_t list[$]);
  int position;
  list = {};
  foreach (ranging_windows[i]) begin
    if (ranging_windows[i].channel != channel || ranging_windows[i].discovery != discovery)
      continue;
    if (onu >= 0 && ranging_windows[i].onu != onu) continue;
    position = list.size();
    while (position > 0 && list[position-1].start > ranging_windows[i].start) position--;
    list.insert(position, ranging_windows[i]);
  end
endfunction

function automatic int unsigned ranging_count(int unsigned channel, bit discovery, int onu = -1);
  ranging_window_t list[$];
  ranging_list(channel, discovery, onu, list);
  return list.size();
endfunction

// Wait until a channel has a number of windows of one kind, at most a number of ticks
task automatic ranging_wait_windows(int unsigned channel, bit discovery, int onu,
                                    int unsigned count, int unsigned ticks);
  int unsigned waited;
  waited = 0;
  while (ranging_count(
      channel, discovery, onu
  ) < count && waited < ticks) begin
    ranging_wait_ticks(1);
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

// Check every answer whose window has closed gave its measurement
task automatic ranging_expect_answers();
  int unsigned expected_data;
  int unsigned closed;
  closed = 0;
  foreach (ranging_answers[i]) begin
    if (ranging_answers[i].finish / FRAME_WORDS + 2 > current_frame) continue;
    closed++;
    expected_data = ranging_answers[i].offset | (ranging_answers[i].channel << RANGING_CHANNEL_BIT);
    check(ranging_events(EVT_RANGING_RESULT, ranging_answers[i].onu, expected_data) > 0, $sformatf(
          "EVT_RANGING_RESULT of onu %0d with data 0x%05h", ranging_answers[i].onu, expected_data));
  end
  check(closed > 0, "at least one answered window closed");
endtask

// Check silence events of the unanswered directed windows that have closed
task automatic ranging_expect_silence();
  int unsigned closed[int unsigned];
  int unsigned expected_data;
  foreach (ranging_windows[i]) begin
    if (ranging_windows[i].discovery || ranging_answer_offset.exists(ranging_windows[i].onu))
      continue;
    if (ranging_windows[i].finish / FRAME_WORDS + 2 > current_frame) continue;
    expected_data = ranging_windows[i].channel << RANGING_CHANNEL_BIT;
    if (!closed.exists(expected_data | ranging_windows[i].onu)) begin
      closed[expected_data|ranging_windows[i].onu] = 0;
    end
    closed[expected_data|ranging_windows[i].onu]++;
  end
  foreach (closed[key]) begin
    check(ranging_events(EVT_RANGING_SILENT, key & 8'hFF, key & ~32'hFF) >= closed[key], $sformatf(
          "%0d EVT_RANGING_SILENT for onu %0d on channel %0d, %0d closed windows",
          ranging_events(
              EVT_RANGING_SILENT, key & 8'hFF, key & ~32'hFF
          ),
          key & 8'hFF,
          key >> RANGING_CHANNEL_BIT,
          closed[key]
          ));
  end
  check(closed.size() > 0, "at least one silent window closed");
endtask

function automatic void ranging_report();
  info($sformatf(
       "measure windows: %0d windows, %0d arrivals and %0d footprints checked against them",
       ranging_windows.size(),
       ranging_arrivals_checked,
       ranging_footprints_checked
       ));
  check(ranging_arrivals_checked > 0, "arrivals were checked against the windows");
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A directed request whose map falls back, and one whose map is lost, are planned again
task automatic test_ranging_requeue();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned LENGTH = 2_000;
  longint unsigned fallback_frame;
  longint unsigned lost_frame;
  ranging_window_t list[$];

  setup_basic();
  reg_write(REG_MAP_DEADLINE, 32'd30_000);
  reg_write(REG_RANGING_WINDOW, {16'(LENGTH), 16'(OFFSET)});
  ranging_answer_offset[2] = 150;
  ranging_answer_offset[3] = 275;
  ranging_start_monitor();
  start_building();
  ranging_wait_ticks(env.tables.map_lead + 3);

  // Plan both requests at the next builds and stall the framer on their maps
  info("ranging_requeue: request of onu 2 planned into a map that falls back");
  ranging_request(2, 0, RESP_OKAY);
  fallback_frame = latest_build() + 1 + BOOKING_HORIZON;
  env.sinks[0].ready_mode = READY_STALL;
  env.sinks[0].stall_frame = fallback_frame;
  env.sinks[0].stall_cycles = 45_000;
  env.sinks[0].stall_armed = 1;
  ranging_wait_ticks(3);
  info("ranging_requeue: request of onu 3 planned into a map that is lost");
  ranging_request(3, 0, RESP_OKAY);
  lost_frame = latest_build() + 1 + BOOKING_HORIZON;

  // Arm the second stall once the first map has settled
  while (latest_settled() < fallback_frame && current_frame < fallback_frame) ranging_wait_ticks(1);
  check(!env.sinks[0].stall_armed, $sformatf(
        "framer stalled on the map of frame %0d", fallback_frame));
  check(env.sinks[0].state(fallback_frame).outcome == COMMIT_FALLBACK, $sformatf(
        "frame %0d committed as a fallback", fallback_frame));
  check(ranging_events(EVT_MAP_FALLBACK, 0) == 1, "EVT_MAP_FALLBACK raised once");
  check(ranging_events(EVT_RANGING_REQUEUED, 2) == 1, "EVT_RANGING_REQUEUED raised for onu 2");
  env.sinks[0].stall_frame  = lost_frame;
  env.sinks[0].stall_cycles = 80_000;
  env.sinks[0].stall_armed  = 1;
  while (latest_settled() < lost_frame && current_frame < lost_frame) ranging_wait_ticks(1);
  ranging_wait_ticks(1);
  check(env.sinks[0].state(lost_frame).outcome == COMMIT_LOST, $sformatf(
        "frame %0d lost", lost_frame));
  check(ranging_events(EVT_MAP_LOST, 0) == 1, "EVT_MAP_LOST raised once");
  check(ranging_events(EVT_RANGING_REQUEUED, 3) == 1, "EVT_RANGING_REQUEUED raised for onu 3");

  // Expect each request planned again at the build after its map settled
  info("ranging_requeue: both requests planned again, sent and measured");
  ranging_wait_windows(0, 0, 2, 1, BOOKING_HORIZON + 4);
  ranging_wait_windows(0, 0, 3, 1, BOOKING_HORIZON + 4);
  ranging_list(0, 0, -1, list);
  foreach (list[i]) begin
    check(
        list[i].frame != fallback_frame && list[i].frame != lost_frame, $sformatf(
        "window of onu %0d in frame %0d lies in a committed normal map", list[i].onu, list[i].frame
        ));
    check(list[i].frame <= lost_frame + BOOKING_HORIZON + 2, $sformatf(
          "window of onu %0d in frame %0d planned within two builds of its map settling",
          list[i].onu,
          list[i].frame
          ));
  end
  check(ranging_count(0, 0, 2) == 1 && ranging_count(0, 0, 3) == 1,
        "each request sent in exactly one committed window");
  if (list.size() > 0) ranging_wait_frame(list[list.size()-1].finish / FRAME_WORDS + 2);
  ranging_wait_ticks(1);
  ranging_expect_answers();
  check(ranging_events(EVT_RANGING_REQUEUED) == 2, "no further EVT_RANGING_REQUEUED");

  expect_outcomes(10 * NUM_CHANNELS, 1, 1);
  expect_strobes();
  ranging_report();
endtask

// Sixteen requests fill a channel's queue, planned requests hold their places until their maps
// commit, and writes are accepted again as the queue drains
task automatic test_ranging_queue();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned LENGTH = 2_000;
  int unsigned requested[$];
  ranging_window_t list[$];
  bit in_order;
  bit back_to_back;

  setup_basic();
  reg_write(REG_RANGING_WINDOW, {16'(LENGTH), 16'(OFFSET)});
  ranging_start_monitor();

  info("ranging_queue: sixteen requests fill the queue of channel 0, the seventeenth is refused");
  for (int i = 0; i < RANGING_QUEUE_DEPTH; i++) begin
    ranging_request(i % 8, 0, RESP_OKAY);
    requested.push_back(i % 8);
  end
  ranging_request(7, 0, RESP_SLVERR);
  if (NUM_CHANNELS == 1) begin
    info("ranging_queue: a request for channel 1 in the single build is refused");
    ranging_request(3, 1, RESP_SLVERR);
  end else begin
    info("ranging_queue: channel 1 keeps its own queue");
    ranging_request(3, 1, RESP_OKAY);
  end

  start_building();
  ranging_wait_ticks(3);
  info("ranging_queue: planned requests stay queued until their maps commit");
  ranging_request(6, 0, RESP_SLVERR);

  // One place frees when the first window's map commits, and the next map commits about
  // 12,000 core cycles after the following tick
  ranging_wait_windows(0, 0, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  info("ranging_queue: the first committed window frees one place");
  ranging_request(5, 0, RESP_OKAY);
  requested.push_back(5);
  ranging_request(4, 0, RESP_SLVERR);

  // Check the windows follow the requests in order, one per frame
  ranging_wait_windows(0, 0, -1, RANGING_QUEUE_DEPTH + 1, RANGING_QUEUE_DEPTH + 4);
  ranging_list(0, 0, -1, list);
  in_order = (list.size() == requested.size());
  back_to_back = 1;
  foreach (list[i]) begin
    if (i < requested.size() && list[i].onu != requested[i]) in_order = 0;
    if (i > 0 && i < RANGING_QUEUE_DEPTH && list[i].frame != list[i-1].frame + 1) back_to_back = 0;
    check(list[i].start % FRAME_WORDS == OFFSET && list[i].finish - list[i].start == LENGTH,
          $sformatf(
          "window of frame %0d at word %0d, %0d words",
          list[i].frame,
          list[i].start % FRAME_WORDS,
          list[i].finish - list[i].start
          ));
  end
  check(in_order, $sformatf(
        "%0d windows follow the %0d requests in order", list.size(), requested.size()));
  check(back_to_back, "the sixteen queued requests planned in consecutive frames");
  if (NUM_CHANNELS > 1) check(ranging_count(1, 0, 3) == 1, "channel 1 window of onu 3 sent");

  // With every earlier request committed the queue is empty and takes sixteen again
  info("ranging_queue: the drained queue takes sixteen requests again");
  ranging_wait_ticks(1);
  for (int i = 0; i < RANGING_QUEUE_DEPTH; i++) ranging_request(i % 8, 0, RESP_OKAY);
  ranging_request(0, 0, RESP_SLVERR);
  ranging_wait_ticks(2);
  ranging_expect_silence();

  expect_outcomes(30 * NUM_CHANNELS);
  expect_strobes();
  ranging_report();
endtask

// Assured queues near the capacity check, under two-frame discovery windows every fourth frame
task automatic test_window_assured();
  localparam int unsigned OFFSET = 10_000;
  localparam int unsigned LENGTH = 2 * WORDS_PER_FRAME;
  localparam int unsigned PERIOD = 4;
  localparam int unsigned ASSURED = 3_900;
  localparam int unsigned FIXED = 400;
  localparam int unsigned FIXED_OFFSET = 5_000;
  localparam int unsigned MEASURED_FRAMES = 48;
  localparam int unsigned LONGEST_FITTING = 97_333;
  int unsigned onu;
  int unsigned profile;
  int unsigned fixed_queue[TB_CHANNELS];
  channel_policy_e policy;
  longint unsigned first;
  longint unsigned last;
  ranging_window_t list[$];
  bit spaced;
  bit [31:0] suspended;

  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});

  // Per channel, S = 3 * 3,900 + 400 = 12,100 words and 8 * S + 3 * 97,200 = 388,400, which
  // leaves 400 words under the 388,800 of the capacity check
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    policy = (c == 0) ? POLICY_CH0 : POLICY_CH1;
    for (int k = 0; k < 3; k++) begin
      onu = 8 * c + k;
      profile = k;
      add_random_onu(onu, profile, 2'(1 << c));
      add_queue(4 * onu, onu, TIER_NON_ASSURED, policy, 16, 0, ASSURED, ASSURED, ASSURED, 0, 1);
      env.measure.add_assured(4 * onu, ASSURED, env.tables.overhead_shadow(profile));
    end
    onu = 8 * c + 3;
    fixed_queue[c] = 4 * onu;
    add_random_onu(onu, 3, 2'(1 << c));
    add_queue(4 * onu, onu, TIER_NON_ASSURED, policy, 16, FIXED, FIXED, 0, FIXED, 0, 1);
    add_periodic(c, 0, PERIODIC_FIXED, 4 * onu, onu, FIXED_OFFSET, FIXED);
    for (int k = 4; k < 6; k++) begin
      onu = 8 * c + k;
      add_random_onu(onu, k % 4, 2'(1 << c));
      add_queue(4 * onu, onu, TIER_BEST_EFFORT, policy, 50, 0, 20_000, 0, 20_000, 0, 1);
    end
  end
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, PERIOD, 0));
  reg_write(REG_DISCOVERY_WINDOW, OFFSET);
  reg_write(REG_DISCOVERY_LENGTH, LENGTH);
  ranging_start_monitor();
  start_building();

  // Measure from the first window on
  ranging_wait_windows(0, 1, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  ranging_list(0, 1, -1, list);
  if (list.size() == 0) return;
  first = list[0].frame;
  info($sformatf(
       "window_assured: windows in service from frame %0d, measuring %0d frames",
       first,
       MEASURED_FRAMES
       ));
  ranging_wait_frame(first + MEASURED_FRAMES + 1);
  last = current_frame - 2;
  env.measure.check_assured(first, last);
  check(last + 1 >= first + MEASURED_FRAMES, $sformatf(
        "assured rate measured over frames %0d to %0d", first, last));

  // Check the cadence and shape of the windows on every channel
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    ranging_list(c, 1, -1, list);
    spaced = 1;
    foreach (list[i]) begin
      if (i > 0 && list[i].frame != list[i-1].frame + PERIOD) spaced = 0;
      check(list[i].start % FRAME_WORDS == OFFSET && list[i].finish - list[i].start == LENGTH,
            $sformatf(
            "channel %0d window of frame %0d at word %0d, %0d words",
            c,
            list[i].frame,
            list[i].start % FRAME_WORDS,
            list[i].finish - list[i].start
            ));
    end
    check(spaced, $sformatf("channel %0d windows every %0d frames", c, PERIOD));
    check(list.size() >= MEASURED_FRAMES / PERIOD, $sformatf(
          "channel %0d sent %0d discovery windows", c, list.size()));
    check(ranging_events(EVT_ITEM_SUSPENDED, fixed_queue[c], c) > 0, $sformatf(
          "EVT_ITEM_SUSPENDED for the fixed queue %0d on channel %0d", fixed_queue[c], c));
  end
  reg_read(REG_ITEMS_SUSPENDED, suspended);
  check(suspended[15:0] > 0, $sformatf("ITEMS_SUSPENDED counts %0d on channel 0", suspended[15:0]));

  // Refuse a cadence and a length just past the capacity check, then take the longest that fits
  info("window_assured: commits past the capacity check are refused");
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 3, 0));
  commit(COMMIT_WINDOW_CAPACITY);
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, PERIOD, 0));
  reg_write(REG_DISCOVERY_LENGTH, LONGEST_FITTING + 1);
  commit(COMMIT_WINDOW_CAPACITY);
  ranging_wait_ticks(1);
  check(ranging_events(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY) == 2,
        "EVT_COMMIT_REFUSED raised twice with WINDOW_CAPACITY");
  reg_write(REG_DISCOVERY_LENGTH, LONGEST_FITTING);
  commit();
  ranging_wait_ticks(env.tables.map_lead + 2);

  expect_outcomes(MEASURED_FRAMES * NUM_CHANNELS);
  expect_strobes();
  ranging_report();
endtask

// Windows back to back, a commit during a window, and discovery disabled under planned windows
task automatic test_window_sequence();
  localparam int unsigned OFFSET = 30_000;
  localparam int unsigned MOVED_OFFSET = 25_000;
  localparam int unsigned LENGTH = 2 * WORDS_PER_FRAME;
  localparam int unsigned PERIOD = 8;
  longint unsigned first;
  ranging_window_t list[$];
  ranging_window_t chain[$];
  ranging_window_t directed[$];
  bit chained;

  setup_basic();
  reg_write(REG_DISCOVERY_WINDOW, OFFSET);
  reg_write(REG_DISCOVERY_LENGTH, LENGTH);
  reg_write(REG_RANGING_WINDOW, {16'(WORDS_PER_FRAME), 16'(OFFSET)});
  ranging_start_monitor();

  info("window_sequence: two-frame windows every second frame fail the capacity check");
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 2, 0));
  commit(COMMIT_WINDOW_CAPACITY);

  // The two directed windows wait for the discovery window, then start where it ends
  info("window_sequence: discovery every eighth frame with two directed windows behind it");
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, PERIOD, 0));
  ranging_request(1, 0, RESP_OKAY);
  ranging_request(5, 0, RESP_OKAY);
  start_building();
  ranging_wait_windows(0, 1, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  ranging_list(0, 1, -1, list);
  if (list.size() == 0) return;
  first = list[0].frame;
  ranging_wait_windows(0, 0, -1, 2, 6);
  ranging_list(0, 0, -1, directed);
  chain = {};
  chain.push_back(list[0]);
  foreach (directed[i]) chain.push_back(directed[i]);
  chained = (chain.size() == 3);
  for (int i = 1; i < chain.size(); i++) begin
    if (chain[i].start != chain[i-1].finish) chained = 0;
    info($sformatf("window_sequence: window %0d runs [%0d, %0d)", i, chain[i].start, chain[i].finish
         ));
  end
  check(chained, "discovery, onu 1 and onu 5 windows back to back");
  if (directed.size() == 2) begin
    check(directed[0].onu == 1 && directed[1].onu == 5, "directed windows in request order");
    check(directed[0].frame == first + 2 && directed[1].frame == first + 3, $sformatf(
          "directed windows in frames %0d and %0d, discovery in %0d",
          directed[0].frame,
          directed[1].frame,
          first
          ));
  end

  // Commit a new offset while the first window is open at the receiver
  ranging_wait_frame(first + 1);
  info("window_sequence: commit during the open window moves later windows only");
  reg_write(REG_DISCOVERY_WINDOW, MOVED_OFFSET);
  commit();
  check(current_frame == first + 1, $sformatf(
        "commit accepted in frame %0d, inside the window of frame %0d", current_frame, first));

  // Disable discovery while the window of first + 8 is open, with two more already planned
  ranging_wait_frame(first + 9);
  info("window_sequence: discovery disabled under planned windows");
  reg_write(REG_DISCOVERY, ranging_discovery_word(0, PERIOD, 0));
  commit();
  check(current_frame == first + 9, $sformatf(
        "disable accepted in frame %0d, inside the window of frame %0d", current_frame, first + 8));
  ranging_wait_frame(first + 4 * PERIOD + 2);

  // Expect the windows of first + 8, 16 and 24, the last at the new offset, and none later
  ranging_list(0, 1, -1, list);
  check(list.size() == 4, $sformatf("%0d discovery windows on channel 0, 4 expected", list.size()));
  foreach (list[i]) begin
    check(list[i].frame == first + i * PERIOD, $sformatf(
          "discovery window %0d in frame %0d, expected %0d", i, list[i].frame, first + i * PERIOD));
    check(list[i].start % FRAME_WORDS == ((i == 3) ? MOVED_OFFSET : OFFSET), $sformatf(
          "discovery window of frame %0d at word %0d", list[i].frame, list[i].start % FRAME_WORDS));
  end
  if (NUM_CHANNELS > 1) begin
    check(ranging_count(1, 1) == 4, $sformatf(
          "%0d discovery windows on channel 1, 4 expected", ranging_count(1, 1)));
  end

  expect_outcomes(30 * NUM_CHANNELS);
  expect_strobes();
  ranging_report();
endtask
