// Assured service beside discovery windows

localparam int unsigned WINDOW_ASSURED_QUEUES = 3;
localparam int unsigned WINDOW_ASSURED_FIXED = 400;
localparam int unsigned WINDOW_ASSURED_EXTRA = 512;
localparam int unsigned WINDOW_ASSURED_EXTRA_ONU = 200;
localparam int unsigned WINDOW_ASSURED_REFUSAL_RATE = 800;

// Write an assured queue with its rates in 1/256 words, as the capacity check reads them
task automatic window_assured_queue(int unsigned queue, int unsigned onu, channel_policy_e policy,
                                    int unsigned burst_words, int unsigned assured_rate,
                                    int unsigned max_rate);
  service_entry_t entry;
  entry = '0;
  entry.valid = 1;
  entry.onu = onu;
  entry.tier = TIER_NON_ASSURED;
  entry.policy = policy;
  entry.weight = 16;
  entry.burst_size = burst_words;
  entry.assured_rate = assured_rate;
  entry.max_rate = max_rate;
  write_service(queue, entry);
endtask

// Rewrite the assured queues of every channel at one rate, maximum rate and burst size
task automatic window_assured_rates(int unsigned assured_words, int unsigned max_words,
                                    int unsigned burst_words);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int k = 0; k < WINDOW_ASSURED_QUEUES; k++) begin
      window_assured_queue(4 * (8 * c + k), 8 * c + k, (c == 0) ? POLICY_CH0 : POLICY_CH1,
                           burst_words, assured_words << RATE_FRAC_W, max_words << RATE_FRAC_W);
    end
  end
endtask

// Request a commit whose capacity check the model must judge as given, draining the events
// around it as a host would
task automatic window_assured_commit(string what, window_limit_e expected);
  window_limit_e limit;
  limit = model.window_capacity_limit();
  check(limit == expected, $sformatf(
        "window_assured: %s, model judges %s, test expects %s", what, limit.name(), expected.name()
        ));
  info($sformatf("window_assured: commit with %s", what));
  window_drain_events();
  commit((limit == WINDOW_FITS) ? COMMIT_OK : COMMIT_WINDOW_CAPACITY);
  window_drain_events();
endtask

// Write or clear 512 best-effort queues of an inactive ONU, which makes the service interval 2
task automatic window_assured_extra(bit valid);
  service_entry_t entry;
  entry = '0;
  entry.valid = valid;
  entry.onu = WINDOW_ASSURED_EXTRA_ONU;
  entry.tier = TIER_BEST_EFFORT;
  entry.policy = POLICY_CH0;
  entry.weight = 1;
  entry.burst_size = 1;
  for (int q = NUM_QUEUES - WINDOW_ASSURED_EXTRA; q < NUM_QUEUES; q++) begin
    write_service(q, entry);
    if (q % 64 == 63) window_drain_events();
  end
endtask

// Give the largest assured rate of the measured queues that the words condition of
// WINDOW_CAPACITY takes on every channel, from the model's other terms
function automatic int unsigned window_assured_largest();
  window_words_t words;
  longint spare;
  longint largest;
  largest = WORDS_PER_FRAME;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    model.window_words(c, 0, words);
    spare = WORDS_PER_FRAME - (words.total - words.assured);
    if (spare < 0) spare = 0;
    if (spare / (words.factor * WINDOW_ASSURED_QUEUES) < largest) begin
      largest = spare / (words.factor * WINDOW_ASSURED_QUEUES);
    end
  end
  return int'(largest);
endfunction

// Refuse one configuration past each limit of WINDOW_CAPACITY, starting each from a base that
// fits: windows over three frames every fourth frame, assured queues of 800 words with a maximum
// rate of 8 and a burst size of 15 frames of it
task automatic window_assured_refusals();
  localparam int unsigned RATE = WINDOW_ASSURED_REFUSAL_RATE;
  int unsigned refused_before;
  int unsigned capacity_rate;

  info("window_assured: commits past each limit of the capacity check are refused");
  refused_before = window_event_count(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY);
  window_assured_rates(RATE, 8 * RATE, 15 * RATE);
  reg_write(REG_DISCOVERY_WINDOW, 10_000);
  reg_write(REG_DISCOVERY_LENGTH, 2 * WORDS_PER_FRAME);
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 4, 0));
  check(model.window_capacity_limit() == WINDOW_FITS, "window_assured: the refusal base fits");

  // Period below the frames a window touches plus one
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 3, 0));
  window_assured_commit("period 3 beside windows over three frames", WINDOW_LIMIT_PERIOD);
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 4, 0));

  // Maximum rate one step below four frames of the assured rate
  window_assured_queue(0, 0, POLICY_CH0, 15 * RATE, RATE << RATE_FRAC_W,
                       ((4 * RATE) << RATE_FRAC_W) - 1);
  window_assured_commit("a maximum rate one step short", WINDOW_LIMIT_MAX_RATE);

  // Burst size one word below seven frames of the assured rate, and the maximum rate within it
  window_assured_queue(0, 0, POLICY_CH0, 7 * RATE - 1, RATE << RATE_FRAC_W,
                       (4 * RATE) << RATE_FRAC_W);
  window_assured_commit("a burst size one word short", WINDOW_LIMIT_BURST);

  // Assured words one past the frame that the model's other terms leave
  capacity_rate = window_assured_largest() + 1;
  window_assured_rates(capacity_rate, 4 * capacity_rate, 7 * capacity_rate);
  window_assured_commit($sformatf("three queues of %0d words", capacity_rate),
                        WINDOW_LIMIT_CAPACITY);

  // Service interval 2 beside windows over seven frames, past the reach of the window plans
  window_assured_rates(RATE, 8 * RATE, 15 * RATE);
  window_assured_extra(1);
  reg_write(REG_DISCOVERY_LENGTH, 6 * WORDS_PER_FRAME);
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 16, 0));
  window_assured_commit("interval 2 beside windows over seven frames", WINDOW_LIMIT_REACH);
  window_assured_extra(0);

  // Take the largest assured rate the capacity allows
  reg_write(REG_DISCOVERY_LENGTH, 2 * WORDS_PER_FRAME);
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, 4, 0));
  window_assured_rates(capacity_rate - 1, 4 * (capacity_rate - 1), 7 * (capacity_rate - 1));
  window_assured_commit($sformatf("three queues of %0d words", capacity_rate - 1), WINDOW_FITS);
  window_run(1);
  check(window_event_count(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY) == refused_before + 5,
        $sformatf(
        "EVT_COMMIT_REFUSED with WINDOW_CAPACITY raised %0d times, 5 expected",
        window_event_count(
            EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY
        ) - refused_before
        ));
endtask

// Refuse a window that touches more frames than the window plans hold, then shorten it to end
// on the last word of the sixth frame it touches
task automatic window_assured_reach(int unsigned offset, inout int unsigned length);
  int unsigned refused_before;

  info($sformatf("window_assured: windows of %0d words at word %0d are refused", length, offset));
  refused_before = window_event_count(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY);
  window_assured_commit("windows past the reach", WINDOW_LIMIT_REACH);
  check(window_event_count(EVT_COMMIT_REFUSED, COMMIT_WINDOW_CAPACITY) == refused_before + 1,
        "EVT_COMMIT_REFUSED with WINDOW_CAPACITY for windows past the reach");
  length = MAX_WINDOW_FRAMES * WORDS_PER_FRAME - offset;
  reg_write(REG_DISCOVERY_LENGTH, length);
endtask

// Assured queues at the capacity check's least maximum rate and burst size, beside discovery
// windows of +window_frames frames at word +window_offset every +window_period frames. A window
// that would touch more than MAX_WINDOW_FRAMES frames is refused first, and the test goes on
// with the longest one that fits from the same word. Every 8-frame span of every assured queue
// is measured from the first reports to +window_after frames after the first window opens. With
// +window_refusals the test then refuses a commit past each limit of WINDOW_CAPACITY.
task automatic test_window_assured();
  int unsigned period;
  int unsigned frames;
  int unsigned offset;
  int unsigned after;
  int unsigned length;
  int unsigned touched;
  int unsigned assured;
  int unsigned onu;
  int unsigned fixed_queue[TB_CHANNELS];
  channel_policy_e policy;
  longint unsigned first_build;
  longint unsigned first;
  longint unsigned measured_first;
  longint unsigned last;
  window_span_t list[$];
  bit spaced;

  if (!$value$plusargs("window_period=%d", period)) period = 5;
  if (!$value$plusargs("window_frames=%d", frames)) frames = 2;
  if (!$value$plusargs("window_offset=%d", offset)) offset = 10_000;
  if (!$value$plusargs("window_after=%d", after)) after = period + 8;

  // Shorten a window past the reach after its refusal
  length = frames * WORDS_PER_FRAME;
  reg_write(REG_DISCOVERY, ranging_discovery_word(1, period, 0));
  reg_write(REG_DISCOVERY_WINDOW, offset);
  reg_write(REG_DISCOVERY_LENGTH, length);
  if ((offset + length - 1) / WORDS_PER_FRAME + 1 > MAX_WINDOW_FRAMES) begin
    window_assured_reach(offset, length);
  end

  touched = (offset + length - 1) / WORDS_PER_FRAME + 1;
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});

  // Per channel, three assured queues, a fixed entry under the windows and best-effort load
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    policy = (c == 0) ? POLICY_CH0 : POLICY_CH1;
    for (int k = 0; k < WINDOW_ASSURED_QUEUES; k++) begin
      onu = 8 * c + k;
      add_random_onu(onu, k, 2'(1 << c));
      add_queue(4 * onu, onu, TIER_NON_ASSURED, policy, 16, 0, 2 * touched + 1, 1, touched + 1,
                0, 1);
    end
    onu = 8 * c + 3;
    fixed_queue[c] = 4 * onu;
    add_random_onu(onu, 3, 2'(1 << c));
    add_queue(4 * onu, onu, TIER_NON_ASSURED, policy, 16, WINDOW_ASSURED_FIXED,
              WINDOW_ASSURED_FIXED, 0, WINDOW_ASSURED_FIXED, 0, 1);
    add_periodic(c, 0, PERIODIC_FIXED, 4 * onu, onu, 5_000, WINDOW_ASSURED_FIXED);
    for (int k = 4; k < 6; k++) begin
      onu = 8 * c + k;
      add_random_onu(onu, k % 4, 2'(1 << c));
      add_queue(4 * onu, onu, TIER_BEST_EFFORT, policy, 50, 0, 20_000, 0, 20_000, 0, 1);
    end
  end

  // Fill 85 percent of what the model's other terms leave at service interval 1
  assured = window_assured_largest() * 85 / 100;
  info($sformatf(
       "window_assured: windows of %0d words at word %0d every %0d frames touch %0d frames, %0d assured queues of %0d words per channel",
       length,
       offset,
       period,
       touched,
       WINDOW_ASSURED_QUEUES,
       assured
       ));
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    policy = (c == 0) ? POLICY_CH0 : POLICY_CH1;
    for (int k = 0; k < WINDOW_ASSURED_QUEUES; k++) begin
      onu = 8 * c + k;
      add_queue(4 * onu, onu, TIER_NON_ASSURED, policy, 16, 0, (2 * touched + 1) * assured,
                assured, (touched + 1) * assured, 0, 1);
      env.measure.add_assured(4 * onu, assured, env.tables.overhead_shadow(k));
    end
  end
  window_assured_commit("the measured windows", WINDOW_FITS);
  set_enable(1);
  first_build_after_tick(first_build);
  measured_first = first_build + env.tables.map_lead + 4;

  // Run to the first window, then measure past it
  ranging_wait_windows(0, 1, -1, 1, BOOKING_HORIZON + env.tables.map_lead + 4);
  ranging_list(0, 1, -1, list);
  if (list.size() == 0) return;
  first = list[0].frame;
  info($sformatf(
       "window_assured: windows in service from frame %0d, measuring frames %0d to %0d",
       first,
       measured_first,
       first + after
       ));
  ranging_run_to(first + after + 2);
  last = current_frame - 2;
  env.measure.check_assured(measured_first, last);
  check(last >= first + after, $sformatf(
        "assured rate measured over frames %0d to %0d", measured_first, last));

  // Check the cadence and shape of the windows and the suspended fixed entry on every channel
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    ranging_list(c, 1, -1, list);
    spaced = 1;
    foreach (list[i]) begin
      if (i > 0 && list[i].frame != list[i-1].frame + period) spaced = 0;
      check(list[i].first % FRAME_WORDS == offset && list[i].stop - list[i].first == length,
            $sformatf(
            "channel %0d window of frame %0d at word %0d, %0d words",
            c,
            list[i].frame,
            list[i].first % FRAME_WORDS,
            list[i].stop - list[i].first
            ));
    end
    check(spaced, $sformatf("channel %0d windows every %0d frames", c, period));
    check(list.size() >= after / period, $sformatf(
          "channel %0d sent %0d discovery windows", c, list.size()));
    check(window_event_seen(EVT_ITEM_SUSPENDED, fixed_queue[c], c), $sformatf(
          "EVT_ITEM_SUSPENDED for the fixed queue %0d on channel %0d", fixed_queue[c], c));
  end

  if ($test$plusargs("window_refusals")) window_assured_refusals();
  window_expect_model();
  expect_outcomes(after * NUM_CHANNELS);
  expect_strobes();
endtask
