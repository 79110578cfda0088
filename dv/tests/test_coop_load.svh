// Cooperative full-load test

// Offered load per channel, in words of each frame. The other queues are offered more than
// their share of 85% of the frame because idle ONUs send no burst overhead. The requests are
// small beside a region and overfill it, so the committed maps reach 85% with 30% of it
// fronthaul. A region stays under 2,000 words so that the first one ends before the quiet
// window at word 3,000. The plusargs +coop_region_words, +coop_other_words, +coop_requests,
// +coop_min_words, +coop_max_words and +coop_min_frames override these values.
localparam int unsigned COOP_LOAD_REGIONS = 8;
localparam int unsigned COOP_LOAD_REGION_WORDS = 1950;
localparam int unsigned COOP_LOAD_OTHER_WORDS = 36_000;
localparam int unsigned COOP_LOAD_OVERHEAD = 40;
localparam int unsigned COOP_LOAD_REQUESTS = 10;
localparam int unsigned COOP_LOAD_MIN_WORDS = 100;
localparam int unsigned COOP_LOAD_MAX_WORDS = 350;
localparam int unsigned COOP_LOAD_MIN_FRAMES = 6;

// Give the channel a queue of this policy is granted on first
function automatic int unsigned home_of(channel_policy_e policy);
  return (policy == POLICY_CH1 || policy == POLICY_BOTH_CH1) ? 1 : 0;
endfunction

// 256 active ONUs with drift and reports, eight fronthaul regions per channel and discovery
// windows, with requests that keep the regions nearly full
task automatic test_coop_load();
  int unsigned queues[$];
  int unsigned entry_count[TB_CHANNELS];
  int unsigned other_onus[TB_CHANNELS];
  int unsigned other_queues[TB_CHANNELS];
  int unsigned queue_words[TB_CHANNELS];
  int unsigned words;
  int unsigned frames;
  int unsigned per_frame;
  bit [1:0] channels;
  int unsigned home;
  int unsigned fixed_index;
  int unsigned fixed_onus[$];
  bit fixed_onu[int unsigned];
  int unsigned region_words;
  int unsigned other_words;
  int unsigned requests;
  int unsigned min_words;
  int unsigned max_words;
  int unsigned min_frames;

  // Take the offered load from the plusargs
  if (!$value$plusargs("coop_frames=%d", frames)) frames = 4;
  if (!$value$plusargs("coop_region_words=%d", region_words)) region_words = COOP_LOAD_REGION_WORDS;
  if (!$value$plusargs("coop_other_words=%d", other_words)) other_words = COOP_LOAD_OTHER_WORDS;
  if (!$value$plusargs("coop_requests=%d", requests)) requests = COOP_LOAD_REQUESTS;
  if (!$value$plusargs("coop_min_words=%d", min_words)) min_words = COOP_LOAD_MIN_WORDS;
  if (!$value$plusargs("coop_max_words=%d", max_words)) max_words = COOP_LOAD_MAX_WORDS;
  if (!$value$plusargs("coop_min_frames=%d", min_frames)) min_frames = COOP_LOAD_MIN_FRAMES;
  info($sformatf(
       "coop load: regions of %0d words, %0d other words, %0d requests of %0d to %0d words per region and frame, deadlines from %0d frames",
       region_words,
       other_words,
       requests,
       min_words,
       max_words,
       min_frames
       ));

  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  entry_count[0] = 0;
  entry_count[1] = 0;
  other_onus[0]  = 0;
  other_onus[1]  = 0;

  // Fronthaul ONUs are 3, 7, ... 31, on both channels in the dual build. Count the other ONUs
  // and queues of each channel, a queue counting on its home channel.
  for (int k = 0; k < COOP_LOAD_REGIONS; k++) queues.push_back(2 * (4 * k + 3));
  for (int o = 0; o < NUM_ONUS; o++) begin
    channels = channels_of(o);
    if (o % 4 == 3 && o < 4 * COOP_LOAD_REGIONS) continue;
    for (int c = 0; c < NUM_CHANNELS; c++) if (channels[c]) other_onus[c]++;
    for (int k = 0; k < 2; k++) other_queues[home_of(policy_of(channels, 2*o+k))]++;
  end

  // Share the other words of each channel among its queues, less the overhead of its bursts
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    queue_words[c] = (other_words - other_onus[c] * COOP_LOAD_OVERHEAD) / other_queues[c];
    info($sformatf(
         "coop load: channel %0d has %0d other ONUs and %0d queues of %0d words each",
         c,
         other_onus[c],
         other_queues[c],
         queue_words[c]
         ));
  end

  // Seven ONUs on one channel hold a fixed grant each
  for (int o = 0; fixed_onus.size() < COOP_LOAD_REGIONS - 1; o++) begin
    if (o % 4 != 3 && channels_of(o) != 2'b11) begin
      fixed_onus.push_back(o);
      fixed_onu[o] = 1;
    end
  end

  for (int o = 0; o < NUM_ONUS; o++) begin
    channels = channels_of(o);
    add_onu(o, o % 4, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0),
            $urandom_range(2000, 0) - 1000);
    if (o % 4 == 3 && o < 4 * COOP_LOAD_REGIONS) begin
      coop_add_queue(2 * o, o, 2 * region_words, 32 * region_words);
      continue;
    end
    words = queue_words[home_of(policy_of(channels, 2*o))];
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels, 2 * o), 1 + $urandom_range(254, 0),
              fixed_onu.exists(o) ? 100 : 0, 1024, words / 2, 2 * words + (fixed_onu.exists(o
              ) ? 100 : 0), words * 8);
    words = queue_words[home_of(policy_of(channels, 2*o+1))];
    add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels, 2 * o + 1), 1 + $urandom_range(
              254, 0), 0, 1024, 0, 2 * words, words * 8);
  end

  // Regions every 6,000 words from word 1,000, fixed grants between them, a window at 3,000
  for (int k = 0; k < COOP_LOAD_REGIONS; k++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      add_periodic(c, entry_count[c], PERIODIC_FRONTHAUL, queues[k], 4 * k + 3, 1000 + 6000 * k,
                   region_words);
      entry_count[c]++;
    end
    if (k == 0) continue;
    fixed_index = fixed_onus[k-1];
    home = (channels_of(fixed_index) == 2'b10) ? 1 : 0;
    add_periodic(home, entry_count[home], PERIODIC_FIXED, 2 * fixed_index, fixed_index,
                 4000 + 6000 * k, 100);
    entry_count[home]++;
  end
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd8, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd3000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd2400);

  // Lower the assured rates to what WINDOW_CAPACITY takes
  fit_assured_rates();

  start_building();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode = READY_RANDOM;
    env.sinks[c].ready_percent = 90;
  end
  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);

  // Offer more than the regions hold, so some requests find no room. The load is measured once
  // twelve frames of requests reach a map, until the requests end.
  per_frame = requests * COOP_LOAD_REGIONS * NUM_CHANNELS;
  env.coop.load_first = current_frame + 12;
  env.coop.load_last = current_frame + frames + 4;
  for (int f = 0; f < frames; f++) begin
    info(
        $sformatf(
        "coop load: request frame %0d of %0d, %0d admitted so far", f + 1, frames, env.coop.admitted
        ));
    coop_random_requests(queues, per_frame, min_words, max_words, min_frames);
    wait_ticks(1);
  end
  coop_drain();
  expect_outcomes(frames * NUM_CHANNELS);
  expect_strobes();
  check(env.windows_seen > 0, $sformatf("%0d quiet windows checked", env.windows_seen));
  coop_expect_targets(frames * COOP_LOAD_REGIONS);
endtask
