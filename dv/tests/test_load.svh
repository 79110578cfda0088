// Load test

// Judge the words condition of WINDOW_CAPACITY with each assured queue in the phase of its
// index, as the service interval once placed them
function automatic bit load_refused_by_index();
  window_words_t words;
  int unsigned interval;
  bit refused;

  interval = model.shadow_interval();
  refused  = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int p = 0; p < int'(interval); p++) begin
      model.window_words(c, p, words, 1);
      if (words.total > WORDS_PER_FRAME) refused = 1;
    end
  end
  info($sformatf(
       "load: service interval %0d, phases by index %s the windows",
       interval,
       refused ? "refuse" : "accept"
       ));
  return refused;
endfunction

// Give the largest assured rate that the words condition of WINDOW_CAPACITY takes for every
// assured queue alike, from the model's other terms on every channel and phase
function automatic int unsigned largest_assured_rate();
  window_words_t words;
  longint spare;
  longint largest;
  largest = WORDS_PER_FRAME;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int p = 0; p < int'(model.shadow_interval()); p++) begin
      model.window_words(c, p, words);
      if (words.queues == 0) continue;
      spare = WORDS_PER_FRAME - (words.total - words.assured);
      if (spare < 0) spare = 0;
      if (spare / (words.factor * words.queues) < largest) begin
        largest = spare / (words.factor * words.queues);
      end
    end
  end
  return int'(largest);
endfunction

// Lower every assured rate above the largest that the capacity check takes to that rate
task automatic fit_assured_rates();
  service_entry_t entry;
  int unsigned largest;
  int unsigned lowered;
  largest = largest_assured_rate();
  lowered = 0;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    entry = model.service_shadow[q];
    if (!entry.valid || (entry.assured_rate >> RATE_FRAC_W) <= largest) continue;
    entry.assured_rate = largest << RATE_FRAC_W;
    write_service(q, entry);
    if (env.measure.assured_target.exists(q)) begin
      env.measure.add_assured(q, largest, env.tables.overhead_shadow(
                              model.onu_shadow[entry.onu].profile));
    end
    lowered++;
  end
  info($sformatf("%0d assured queues lowered to %0d words, the largest WINDOW_CAPACITY takes",
                 lowered, largest));
endtask

// Every ONU and queue in use with full backlog, mixed tiers and weights, for 16 frames. Each ONU
// has four queues with the assured queue first. With +frame_start the first fixed entry of each
// channel starts at word 0 of even frames and the discovery windows at word 0, so the build
// limit of a frame before an even frame or a window comes from the first item of the next frame.
// With +assured_spans the assured queues ask for 45 words per frame, which the windows accept only
// with the assured queues spread over the phases, and every 8-frame span of every assured queue
// is measured. Assured rates above what WINDOW_CAPACITY takes beside its other terms are lowered
// to that rate before the commit. The EqD writes of the 256 ONUs take effect eight a frame on each channel and block
// each ONU for the frame of its move, so an assured queue whose service falls in that frame is
// short. With +assured_settled as well, the spans are measured from the frame after the last of
// these moves, so that only the windows and the load meet the rate.
task automatic test_load();
  int unsigned next_entry[TB_CHANNELS];
  int unsigned fixed_onus;
  bit [1:0] channels;
  int unsigned home;
  int unsigned queue;
  bit frame_start;
  bit assured_spans;
  bit assured_settled;
  longint unsigned settled_frame;
  int unsigned assured_words;
  int unsigned profile;
  int unsigned swaps;
  longint unsigned first_frame;
  longint unsigned last_frame;
  tier_e tier;

  frame_start = $test$plusargs("frame_start");
  assured_spans = $test$plusargs("assured_spans");
  assured_settled = $test$plusargs("assured_settled");
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});
  next_entry[0] = 0;
  next_entry[1] = 0;
  fixed_onus = 24;
  for (int o = 0; o < NUM_ONUS; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    profile = $urandom_range(3, 0);
    add_random_onu(o, profile, channels);
    for (int k = 0; k < 4; k++) begin
      queue = 4 * o + k;
      tier  = (k < 2) ? TIER_NON_ASSURED : TIER_BEST_EFFORT;
      assured_words = assured_spans ? 45 : (o < fixed_onus) ? 20 : 30;

      // Make the first queue of each ONU its assured queue
      if (k == 0 && o < fixed_onus) begin
        add_queue(queue, o, tier, policy_of(channels, queue), 1 + $urandom_range(254, 0), 120, 1024,
                  assured_words, 400, 0, 1);
      end else if (k == 0) begin
        add_queue(queue, o, tier, policy_of(channels, queue), 1 + $urandom_range(254, 0), 0, 1024,
                  assured_words, 400, 0, 1);
      end else begin
        add_queue(queue, o, tier, policy_of(channels, queue), 1 + $urandom_range(254, 0), 0, 1024,
                  0, 50 + $urandom_range(350, 0), 0, 1);
      end
      if (k == 0 && assured_spans) begin
        env.measure.add_assured(queue, assured_words, env.tables.overhead_shadow(profile));
      end
    end
  end

  // Fixed entries, one per ONU of the first group, spread over each home channel
  for (int o = 0; o < fixed_onus; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    if (frame_start && next_entry[home] == 0) begin
      add_periodic(home, next_entry[home], PERIODIC_FIXED, 4 * o, o, 0, 120, 1, 0);
    end else begin
      add_periodic(home, next_entry[home], PERIODIC_FIXED, 4 * o, o, 1000 + 1900 * o, 120);
    end
    next_entry[home]++;
  end

  // Discovery windows every fifth frame, clear of the fixed entries unless they open at word 0.
  // The single build serves its 1,024 queues every fourth frame, and the capacity check then
  // refuses a shorter period.
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd5, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, frame_start ? 32'd0 : 32'd46_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd1500);
  if (frame_start) info("load: fixed entries and discovery windows at the start of the frame");

  // Lower the assured rates to what WINDOW_CAPACITY takes
  fit_assured_rates();

  // Show that the windows fit only with the assured queues spread over the phases
  if (assured_spans) begin
    check(load_refused_by_index(), "load: phases by index would refuse the windows");
    check(model.window_capacity_limit() == WINDOW_FITS, $sformatf(
          "load: WINDOW_CAPACITY judges %s, WINDOW_FITS expected",
          model.window_capacity_limit().name()));
  end

  swaps = model.commit_swaps;
  start_building();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode = READY_RANDOM;
    env.sinks[c].ready_percent = 90;
  end

  // Measure maps built once the poll grants of the first frames on the new tables have brought
  // reports from every queue. Those frames start at the swap's frame plus the map lead, and
  // their reports reach the builds a map lead and a service interval later.
  if (assured_spans) begin
    while (model.commit_swaps == swaps) wait_ticks(1);
    first_frame = longint'(model.commit_swap_frame) + 2 * env.tables.map_lead + 8;

    // Wait for the build that takes the last EqD move, then measure from the frame after it
    if (assured_settled) begin
      while (model.updates_queued.size() != 0 || model.updates_waiting.size() != 0) wait_ticks(1);
      settled_frame = longint'(model.last_built_frame()) + 1;
      info($sformatf("load: last EqD move taken by the build of frame %0d", settled_frame - 1));
      if (settled_frame > first_frame) first_frame = settled_frame;
    end
    info($sformatf("load: tables in force from frame %0d, measuring assured spans from frame %0d",
                   model.commit_swap_frame + env.tables.map_lead, first_frame));
    while (current_frame < first_frame + 17) wait_ticks(1);
    last_frame = current_frame - 2;
    env.measure.check_assured(first_frame, last_frame);
    check(last_frame >= first_frame + 15, $sformatf(
          "assured rate measured over frames %0d to %0d", first_frame, last_frame));
  end else begin
    wait_ticks(env.tables.map_lead + 16);
  end
  expect_outcomes(16 * NUM_CHANNELS);
  expect_strobes();
  check(env.dynamic_grants.size() > 256, $sformatf(
        "%0d queues got dynamic grants", env.dynamic_grants.size()));
  check(env.windows_seen > 0, $sformatf("%0d quiet windows checked", env.windows_seen));
endtask
