// Window capacity at its limit

localparam int unsigned CAPACITY_ASSURED = 4;
localparam int unsigned CAPACITY_HEAD_SPARE = 900;
localparam int unsigned CAPACITY_TAIL_OFFSET = 45_000;
localparam int unsigned CAPACITY_DISCOVERY_OFFSET = 30_000;
localparam int unsigned CAPACITY_DISCOVERY_LENGTH = 40_000;
localparam int unsigned CAPACITY_DISCOVERY_PERIOD = 8;
localparam int unsigned CAPACITY_RANGING_OFFSET = 40_000;
localparam int unsigned CAPACITY_RANGING_LENGTH = 20_000;
localparam int unsigned CAPACITY_POLL_WORDS = 16;
localparam int unsigned CAPACITY_POLL_INTERVAL = 2;
localparam int unsigned CAPACITY_REQUESTS = 2;
localparam int unsigned CAPACITY_AFTER = 14;
localparam int unsigned CAPACITY_LOAD_WORDS = 60_000;

// Assured rates, fixed lengths and the factor of the assured words, per channel
int unsigned capacity_rate[TB_CHANNELS][CAPACITY_ASSURED];
int unsigned capacity_head[TB_CHANNELS];
int unsigned capacity_tail[TB_CHANNELS];
int unsigned capacity_factor;

function automatic int unsigned capacity_onu(int unsigned channel, int unsigned slot);
  return 8 * channel + slot;
endfunction

function automatic channel_policy_e capacity_policy(int unsigned channel);
  return (channel == 0) ? POLICY_CH0 : POLICY_CH1;
endfunction

// Write the assured queue of one slot. The maximum rate and the burst size leave room for one
// more word of assured rate and for a window one frame longer, so that each refusal below comes
// from the words condition. The queue is best effort, so that the rounds grant it nothing
// beside the load queue and only the assured pass serves it.
task automatic capacity_assured_queue(int unsigned channel, int unsigned slot, int unsigned rate);
  int unsigned onu;
  onu = capacity_onu(channel, slot);
  add_queue(4 * onu, onu, TIER_BEST_EFFORT, capacity_policy(channel), 1, 0,
            (capacity_factor + 2) * (rate + 1), rate, ((capacity_factor + 1) / 2 + 1) * rate, 0, 1);
endtask

// Write the fixed entry that starts the even frames, with its footprint from word 0 less a shift
task automatic capacity_head_entry(int unsigned channel, int unsigned length, int unsigned shift = 0);
  int unsigned onu;
  onu = capacity_onu(channel, 4);
  add_queue(4 * onu, onu, TIER_NON_ASSURED, capacity_policy(channel), 16, length, length + 16, 0,
            length, 0, 1);
  add_periodic(channel, 0, PERIODIC_FIXED, 4 * onu, onu, env.tables.overhead_shadow(0) -
               env.tables.drift_margin_written - shift, length, 1, 0);
endtask

// Write the fixed entry that ends the even frames and runs into the odd ones
task automatic capacity_tail_entry(int unsigned channel, int unsigned length);
  int unsigned onu;
  onu = capacity_onu(channel, 5);
  add_queue(4 * onu, onu, TIER_NON_ASSURED, capacity_policy(channel), 16, length, length + 16, 0,
            length, 0, 1);
  add_periodic(channel, 1, PERIODIC_FIXED, 4 * onu, onu, CAPACITY_TAIL_OFFSET, length, 1, 0);
endtask

// Give the words of a service frame on a channel with the model's terms
function automatic longint capacity_words(int unsigned channel, output window_words_t words);
  model.window_words(channel, 0, words);
  return words.total;
endfunction

// Write one channel's population, then fill its service frame to the last word. The assured
// queues take what the model's other terms leave, less a spare that goes to the fixed entry.
task automatic capacity_population(int unsigned channel);
  window_words_t words;
  longint rest;
  int unsigned share;
  int unsigned onu;

  // Write every queue with placeholder rates and lengths
  for (int s = 0; s < 8; s++) add_random_onu(capacity_onu(channel, s), s % 4, 2'(1 << channel));
  for (int s = 0; s < CAPACITY_ASSURED; s++) capacity_assured_queue(channel, s, 1);
  capacity_head_entry(channel, 1);
  capacity_tail_entry(channel, FRAME_WORDS + MAX_SPAN - CAPACITY_TAIL_OFFSET -
                      env.tables.drift_margin_written);
  onu = capacity_onu(channel, 6);
  add_queue(4 * onu, onu, TIER_NON_ASSURED, capacity_policy(channel), 255, 0, CAPACITY_LOAD_WORDS,
            0, CAPACITY_LOAD_WORDS, 0, 1);
  onu = capacity_onu(channel, 7);
  add_queue(4 * onu, onu, TIER_BEST_EFFORT, capacity_policy(channel), 4, 0, 400, 0, 200, 0);

  // Share the assured words out, the first queue taking the remainder
  void'(capacity_words(channel, words));
  capacity_factor = int'(words.factor);
  rest = words.total - words.assured - 1;
  share = int'((FRAME_WORDS - rest - CAPACITY_HEAD_SPARE) / words.factor);
  for (int s = CAPACITY_ASSURED - 1; s >= 0; s--) begin
    capacity_rate[channel][s] = (s == 0) ? share - 3 * (share / 4) : share / 4;
    capacity_assured_queue(channel, s, capacity_rate[channel][s]);
  end

  // Fill the frame with the fixed entry at its head
  capacity_tail[channel] = FRAME_WORDS + MAX_SPAN - CAPACITY_TAIL_OFFSET -
      env.tables.drift_margin_written;
  capacity_head[channel] = 1 + FRAME_WORDS - int'(capacity_words(channel, words));
  capacity_head_entry(channel, capacity_head[channel]);
  void'(capacity_words(channel, words));
  info($sformatf(
       "window_capacity: channel %0d assured %0d x %0d, overheads %0d, polls %0d, periodic %0d, edges %0d, gap %0d, total %0d",
       channel,
       words.factor,
       words.assured / words.factor,
       words.overheads,
       words.polls,
       words.periodic,
       words.edges,
       words.gap,
       words.total
       ));
  check(words.total == FRAME_WORDS, $sformatf(
        "window_capacity: channel %0d service frame filled, %0d words", channel, words.total));
  for (int s = 0; s < CAPACITY_ASSURED; s++) begin
    onu = capacity_onu(channel, s);
    env.measure.add_assured(4 * onu, capacity_rate[channel][s], env.tables.overhead_shadow(s));
  end
endtask

// Request a commit that the model must judge as given, and count its refusal event
task automatic capacity_commit(string what, window_limit_e expected);
  window_limit_e limit;
  int unsigned refused_before;
  limit = model.window_capacity_limit();
  check(limit == expected, $sformatf(
        "window_capacity: %s, model judges %s, test expects %s", what, limit.name(), expected.name()
        ));
  info($sformatf("window_capacity: commit with %s", what));
  window_drain_events();
  refused_before = window_event_count(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY);
  commit((limit == WINDOW_FITS) ? COMMIT_OK : COMMIT_WINDOW_CAPACITY);
  window_drain_events();
  if (limit == WINDOW_FITS) return;
  check(window_event_count(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY) == refused_before + 1,
        $sformatf("window_capacity: %s raises EVT_COMMIT_REFUSED with status 9", what));
endtask

// Write a profile as it is in force, with extra words of delimiter
task automatic capacity_profile(int unsigned index, int unsigned extra);
  profile_entry_t profile;
  profile = env.tables.profile_active[index];
  profile.delimiter = 4'(int'(profile.delimiter) + extra);
  write_profile(index, profile);
endtask

// Refuse one configuration past the limit by each term, each from the filled frame
task automatic capacity_refusals();
  int unsigned c;

  info("window_capacity: commits past the words condition by each term are refused");

  // Assured words
  c = 0;
  capacity_assured_queue(c, 0, capacity_rate[c][0] + 1);
  capacity_commit("one more assured word", WINDOW_LIMIT_CAPACITY);
  capacity_assured_queue(c, 0, capacity_rate[c][0]);

  // Poll grants, which stay in the shadow register while the maps use the old ones
  reg_write(REG_REPORT_POLL, {16'(CAPACITY_POLL_WORDS + 1), 8'd0, 8'(CAPACITY_POLL_INTERVAL)});
  capacity_commit("one more poll word", WINDOW_LIMIT_CAPACITY);
  window_run(2);
  reg_write(REG_REPORT_POLL, {16'(CAPACITY_POLL_WORDS), 8'd0, 8'(CAPACITY_POLL_INTERVAL)});

  // Burst overheads of the queues of profile 2
  capacity_profile(2, 1);
  capacity_commit("one more overhead word in profile 2", WINDOW_LIMIT_CAPACITY);
  capacity_profile(2, 0);

  // Largest overhead, in profile 3
  capacity_profile(3, 1);
  capacity_commit("one more overhead word in profile 3", WINDOW_LIMIT_CAPACITY);
  capacity_profile(3, 0);

  // Periodic footprints, the carried tail and an early footprint, on the last channel
  c = NUM_CHANNELS - 1;
  capacity_head_entry(c, capacity_head[c] + 1);
  capacity_commit("one more fixed word", WINDOW_LIMIT_CAPACITY);
  capacity_head_entry(c, capacity_head[c]);
  capacity_tail_entry(c, capacity_tail[c] + 1);
  capacity_commit("a tail one word past MAX_SPAN", WINDOW_LIMIT_CAPACITY);
  capacity_tail_entry(c, capacity_tail[c]);
  capacity_head_entry(c, capacity_head[c], 1);
  capacity_commit("a footprint one word into the frame before", WINDOW_LIMIT_CAPACITY);
  capacity_head_entry(c, capacity_head[c]);

  // Directed windows into a third frame, which serve three services in advance
  reg_write(REG_RANGING_WINDOW, {16'(2 * FRAME_WORDS - CAPACITY_RANGING_OFFSET + 1),
                                 16'(CAPACITY_RANGING_OFFSET)});
  capacity_commit("directed windows over three frames", WINDOW_LIMIT_CAPACITY);
  reg_write(REG_RANGING_WINDOW, {16'(CAPACITY_RANGING_LENGTH), 16'(CAPACITY_RANGING_OFFSET)});
  check(model.window_capacity_limit() == WINDOW_FITS, "window_capacity: the shadow banks fit again"
        );
endtask

// Check that a directed window keeps four free frames from the windows on either side
function automatic void capacity_check_spacing(int unsigned channel);
  window_span_t list[$];
  window_span_t directed[$];
  longint unsigned last_frame;
  int unsigned pairs;
  ranging_list(channel, 1, -1, list);
  ranging_list(channel, 0, -1, directed);
  foreach (directed[i]) begin
    int position;
    position = list.size();
    while (position > 0 && list[position-1].first > directed[i].first) position--;
    list.insert(position, directed[i]);
  end
  pairs = 0;
  for (int i = 1; i < list.size(); i++) begin
    if (list[i].discovery && list[i-1].discovery) continue;
    last_frame = (list[i-1].stop - 1) / FRAME_WORDS;
    pairs++;
    check(list[i].frame >= last_frame + WINDOW_SPACING, $sformatf(
          "channel %0d window of frame %0d opens %0d frames after the last frame %0d of the one before",
          channel,
          list[i].frame,
          list[i].frame - last_frame,
          last_frame
          ));
  end
  check(ranging_count(channel, 0) > 0 && pairs > 0, $sformatf(
        "channel %0d sent %0d directed windows beside %0d discovery windows",
        channel,
        ranging_count(
            channel, 0
        ),
        ranging_count(
            channel, 1
        )
        ));
endfunction

// Write REPORT_POLL while a commit is pending, which the shadowed register refuses, and take the
// new value with the swap of a commit made while building is stopped
task automatic capacity_poll_locked();
  int unsigned swaps_before;
  bit [31:0] value;
  bit [31:0] data;

  info("window_capacity: REPORT_POLL is locked while a commit is pending");
  set_enable(0);
  wait_ticks(1);
  while (word_count < 300 || word_count > 20_000) @(negedge clk_core);
  wait_model_settled();
  swaps_before = model.commit_swaps;
  reg_write(REG_COMMIT, 32'h1);
  follow_commit_swap(swaps_before);
  value = {16'(CAPACITY_POLL_WORDS - 1), 8'd0, 8'(CAPACITY_POLL_INTERVAL)};
  check(model.write_refused_by_commit(REG_REPORT_POLL), "model refuses REPORT_POLL while pending");
  u_host.write_expect(REG_REPORT_POLL, value, RESP_SLVERR);
  wait_commit_done();
  reg_write(REG_REPORT_POLL, value);
  reg_read(REG_REPORT_POLL, data);
  check(data == value, $sformatf("REPORT_POLL reads the shadow value 0x%08h, 0x%08h", data, value));
endtask

// Fill the service frame of every channel to exactly 48,600 words with every term of the
// WINDOW_CAPACITY words condition: assured queues of all four profiles with polls of every queue,
// a non-assured load queue that takes every word the assured pass leaves,
// a fixed entry from word 0, a fixed entry that carries MAX_SPAN words into the odd frames, and
// discovery and directed windows over two frames each. Every 8-frame span of every assured queue
// is measured from the first reports to CAPACITY_AFTER frames after the first window. Each term
// is then grown past the limit and refused.
task automatic test_window_capacity();
  longint unsigned first_build;
  longint unsigned measured_first;
  longint unsigned first;
  longint unsigned last;
  window_span_t list[$];

  // Clear the window lists, and answer no directed window
  window_spans = {};
  window_maps_seen.delete();
  window_spans_checked.delete();
  window_events = {};
  window_answer_offsets = {};
  window_arrivals_checked = 0;
  window_answers_sent = 0;
  capacity_factor = 1;

  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'(CAPACITY_POLL_WORDS), 8'd0, 8'(CAPACITY_POLL_INTERVAL)});
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, CAPACITY_DISCOVERY_PERIOD, 0));
  reg_write(REG_DISCOVERY_WINDOW, CAPACITY_DISCOVERY_OFFSET);
  reg_write(REG_DISCOVERY_LENGTH, CAPACITY_DISCOVERY_LENGTH);
  reg_write(REG_RANGING_WINDOW, {16'(CAPACITY_RANGING_LENGTH), 16'(CAPACITY_RANGING_OFFSET)});
  for (int c = 0; c < NUM_CHANNELS; c++) capacity_population(c);
  capacity_commit("every service frame filled", WINDOW_FITS);
  set_enable(1);
  first_build_after_tick(first_build);
  measured_first = first_build + env.tables.map_lead + 4;

  // Ask for directed windows of the best-effort ONU of each channel
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int r = 0; r < CAPACITY_REQUESTS; r++) ranging_request(capacity_onu(c, 7), c, 0);
  end

  // Run to the first window, then measure past it
  ranging_wait_windows(0, 1, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  ranging_list(0, 1, -1, list);
  if (list.size() == 0) return;
  first = list[0].frame;
  info($sformatf(
       "window_capacity: windows in service from frame %0d, measuring frames %0d to %0d",
       first,
       measured_first,
       first + CAPACITY_AFTER
       ));
  ranging_run_to(first + CAPACITY_AFTER + 2);
  last = current_frame - 2;
  env.measure.check_assured(measured_first, last);
  for (int c = 0; c < NUM_CHANNELS; c++) capacity_check_spacing(c);

  capacity_refusals();
  capacity_poll_locked();
  window_expect_model();
  expect_outcomes(CAPACITY_AFTER * NUM_CHANNELS);
  expect_strobes();
endtask
