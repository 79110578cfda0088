// Cooperative request tests

localparam longint FRAME_NS = 125_000;

int unsigned coop_tag = 0;
int unsigned coop_next_entry[TB_CHANNELS];

// Load the time of day at the next PPS edge and wait until its snapshot lands
task automatic coop_load_time();
  u_time.load(48'd1_700_000_000, 30'd0);
  u_time.pps_pulse();
  u_du.wait_time_valid();
  info("coop: time of day valid");
endtask

// Add a fronthaul queue with its service entry and credit account
task automatic coop_add_queue(int unsigned queue, int unsigned onu, int unsigned max_words,
                              int unsigned burst_words);
  add_queue(queue, onu, TIER_FRONTHAUL, policy_of(channels_of(onu), queue), 1, 0, burst_words, 0,
            max_words, 0);
  env.coop.add_queue(queue);
endtask

// Queue one request with a deadline some ns after the time of day now
task automatic coop_post(int unsigned queue, int unsigned words, longint deadline_ns);
  bit [31:0] seconds;
  bit [NS_W-1:0] nanoseconds;
  u_du.deadline_after(deadline_ns, seconds, nanoseconds);
  u_du.post(16'(coop_tag), queue_t'(queue), 32'(words * 8 - $urandom_range(7, 0)), seconds,
            nanoseconds);
  coop_tag++;
endtask

// Send requests of random queues, sizes and deadlines in one safe window, back to back in bursts
task automatic coop_random_requests(int unsigned queues[$], int unsigned count,
                                    int unsigned min_words, int unsigned max_words,
                                    int unsigned min_frames = 4);
  u_du.wait_safe();
  for (int i = 0; i < count; i++) begin
    int unsigned pick;
    longint deadline_ns;
    pick = $urandom_range(99, 0);
    deadline_ns = longint'($urandom_range(17 * FRAME_NS, min_frames * FRAME_NS));
    if (pick < 3) deadline_ns = longint'($urandom_range(FRAME_NS, 1));
    coop_post(queues[$urandom_range(queues.size()-1, 0)], $urandom_range(max_words, min_words),
              deadline_ns);
    if ($urandom_range(3, 0) == 0) u_du.wait_sent();
    if ($urandom_range(3, 0) == 0) wait_core($urandom_range(40, 1));
  end
  u_du.wait_all_verdicts();
endtask

// Run until every booking is delivered or its frame is past
task automatic coop_drain();
  int unsigned ticks;
  ticks = 0;
  while (env.coop.open_bookings() > 0 && ticks < BOOKING_HORIZON + 8) begin
    wait_ticks(1);
    ticks++;
  end
  check(env.coop.open_bookings() == 0, $sformatf(
        "%0d bookings still open after %0d frames", env.coop.open_bookings(), ticks));
endtask

// Check the figures every cooperative test must meet
task automatic coop_expect_targets(int unsigned min_admitted);
  check(env.coop.admitted >= min_admitted, $sformatf(
        "%0d requests admitted, at least %0d expected", env.coop.admitted, min_admitted));
  check(env.coop.misses == 0, $sformatf(
        "%0d admitted requests missed their deadline", env.coop.misses));
  check(env.coop.latency_over == 0, $sformatf(
        "%0d verdicts later than 64 cycles", env.coop.latency_over));
endtask

// Small population with fixed, assured and best-effort queues and four fronthaul queues
task automatic coop_setup_moderate(output int unsigned queues[$]);
  bit [1:0] channels;
  int unsigned home;
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  coop_next_entry[0] = 0;
  coop_next_entry[1] = 0;
  for (int o = 0; o < 16; o++) begin
    channels = channels_of(o);
    add_onu(o, o % 4, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0),
            $urandom_range(2000, 0) - 1000);
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels, 2 * o), 16, (o < 3) ? 200 : 0, 1200,
              200, 800, 3000);
    add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels, 2 * o + 1), 4, 0, 1200, 0, 600,
              4000);
  end

  // Fronthaul ONUs 19, 23, 27 and 31 hold one queue each, on both channels in the dual build
  queues = {100, 101, 102, 103};
  for (int k = 0; k < 4; k++) begin
    add_onu(19 + 4 * k, 3, channels_of(19 + 4 * k), $urandom_range(40_000, 500), $urandom_range(
            999_999, 0), $urandom_range(2000, 0) - 1000);
    coop_add_queue(queues[k], 19 + 4 * k, 4000, 32_000);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_periodic(c, coop_next_entry[c], PERIODIC_FRONTHAUL, 100, 19, 4000 + 500 * c, 1000);
    add_periodic(c, coop_next_entry[c] + 1, PERIODIC_FRONTHAUL, 101, 23, 12_000, 800);
    add_periodic(c, coop_next_entry[c] + 2, PERIODIC_FRONTHAUL, 102, 27, 20_000, 1500, 1, c);
    add_periodic(c, coop_next_entry[c] + 3, PERIODIC_FRONTHAUL, 103, 31, 30_000, 1000);
    coop_next_entry[c] += 4;
  end

  // Fixed grants away from the regions
  for (int o = 0; o < 3; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    add_periodic(home, coop_next_entry[home], PERIODIC_FIXED, 2 * o, o, 35_000 + 1500 * o, 200);
    coop_next_entry[home]++;
  end

  // Discovery windows every fourth frame, clear of the regions
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd4, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd41_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd3000);
endtask

// Moderate load with random requests, every verdict compared with the model
task automatic test_coop();
  int unsigned queues[$];
  int unsigned frames;
  verdict_rec_t verdict;
  longint unsigned latency;
  if (!$value$plusargs("coop_frames=%d", frames)) frames = 6;
  coop_setup_moderate(queues);
  start_building();
  wait_ticks(1);

  info("coop: rejections before the time of day is valid");
  u_du.request(16'hF000, 10'd100, 32'd800, 32'd0, 30'd0);
  u_du.wait_verdict(verdict, latency);
  check(verdict.reason == REASON_TIME_INVALID, $sformatf("verdict %016h without time", 64'(verdict)
        ));
  u_du.request(16'hF001, 10'd5, 32'd800, 32'd0, 30'd0);
  u_du.wait_verdict(verdict, latency);
  check(verdict.reason == REASON_UNKNOWN_QUEUE, $sformatf(
        "verdict %016h for a queue without fronthaul entry", 64'(verdict)));

  // A first beat with tlast is a whole request, and the stray second beat then pairs with the
  // first beat of the next request, whose second beat is dropped
  u_du.request(16'hF002, 10'd100, 32'd800, 32'd0, 30'd0, 1);
  u_du.request(16'hF003, 10'd100, 32'd800, 32'd0, 30'd0);
  u_du.wait_all_verdicts();
  check(env.coop.rejected[REASON_MALFORMED] == 2, $sformatf(
        "%0d malformed verdicts for a request with tlast on its first beat",
        env.coop.rejected[REASON_MALFORMED]
        ));

  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);

  info("coop: beyond the horizon and past deadlines");
  u_du.wait_safe();
  coop_post(100, 10, longint'(1) << 32);
  coop_post(101, 10, -longint'(FRAME_NS));
  coop_post(103, 10, 0);
  u_du.wait_all_verdicts();

  for (int f = 0; f < frames; f++) begin
    info($sformatf("coop: request frame %0d of %0d", f + 1, frames));
    coop_random_requests(queues, 12, 20, 400);
    wait_ticks(1);
  end
  coop_drain();
  expect_outcomes(frames * NUM_CHANNELS);
  expect_strobes();
  coop_expect_targets(frames * 4);
endtask

// Fill every occurrence but the earliest, then book the earliest with requests back to back
task automatic test_coop_latency();
  int unsigned queues[$];
  int unsigned candidates;
  longint unsigned earliest;
  longint far_ns;
  verdict_rec_t verdict;
  longint unsigned latency;
  coop_setup_moderate(queues);
  u_du.ready_percent = 100;
  start_building();
  coop_load_time();
  wait_ticks(env.tables.map_lead + 4);

  // One frame of queue 101 holds 800 words, and its candidates run from the frame after the
  // seal to the horizon
  u_du.wait_safe();
  candidates = current_frame + BOOKING_HORIZON - model.last_built_frame();
  far_ns = longint'(BOOKING_HORIZON + 2) * FRAME_NS;
  candidates *= NUM_CHANNELS;
  info($sformatf("coop: filling %0d occurrences of queue 101 latest first", candidates - 1));
  earliest = model.last_built_frame() + 1;
  for (int i = 0; i < candidates - 1; i++) coop_post(101, 800, far_ns);
  coop_post(101, 800, far_ns);
  coop_post(101, 1, far_ns);
  for (int i = 0; i < 32; i++) coop_post(queues[i%4], 1 + $urandom_range(300, 0), far_ns);

  // Check that the last full request took the earliest occurrence and the next found no room
  for (int i = 0; i < candidates + 1; i++) begin
    u_du.wait_verdict(verdict, latency);
    if (i == candidates - 1) begin
      check(verdict.admit && verdict.frame == rframe_t'(earliest), $sformatf(
            "request with only the earliest occurrence free: verdict %016h, frame %0d expected",
            64'(verdict),
            earliest
            ));
    end
  end
  check(!verdict.admit && verdict.reason == REASON_NO_ROOM, $sformatf(
        "request after every occurrence is full: verdict %016h", 64'(verdict)));
  u_du.wait_all_verdicts();

  // Repeat back to back with random verdict backpressure
  u_du.ready_percent = 60;
  for (int f = 0; f < 3; f++) begin
    u_du.wait_safe();
    for (int i = 0; i < 48; i++) begin
      coop_post(queues[$urandom_range(3, 0)], 1 + $urandom_range(200, 0), longint'($urandom_range(
                17 * FRAME_NS, 5 * FRAME_NS)));
    end
    u_du.wait_all_verdicts();
    wait_ticks(1);
  end
  coop_drain();
  expect_strobes();
  coop_expect_targets(candidates);
endtask

// Book far ahead until the rate is exceeded, then keep asking every frame
task automatic test_coop_rate();
  int unsigned queues[$];
  int unsigned start_ticks;
  longint unsigned admitted_words;
  longint unsigned allowed;
  verdict_rec_t verdict;
  longint unsigned latency;
  coop_setup_moderate(queues);

  // Queue 104 of ONU 35 refills 200 words a frame up to 1,600
  add_onu(35, 3, channels_of(35), $urandom_range(40_000, 500), 0, 0);
  coop_add_queue(104, 35, 200, 1600);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_periodic(c, coop_next_entry[c], PERIODIC_FRONTHAUL, 104, 35, 45_000, 1000);
  end
  start_building();
  coop_load_time();
  wait_ticks(10);

  info("coop: booking queue 104 far ahead until the rate is exceeded");
  start_ticks = ticks_done;
  admitted_words = 0;
  for (int f = 0; f < 8; f++) begin
    longint deadline_ns;
    u_du.wait_safe();
    deadline_ns = longint'(BOOKING_HORIZON + 1) * FRAME_NS;
    if (f > 0) deadline_ns = longint'($urandom_range(17 * FRAME_NS, 6 * FRAME_NS));
    for (int i = 0; i < 24; i++) begin
      coop_post(104, 100, deadline_ns);
      u_du.wait_sent();
      u_du.wait_verdict(verdict, latency);
      if (verdict.admit) admitted_words += 100;
      if (verdict.reason == REASON_RATE_EXCEEDED) break;
    end
    allowed = 1600 + 200 * longint'(ticks_done - start_ticks + 1);
    check(admitted_words <= allowed, $sformatf(
          "queue 104 admitted %0d words over %0d frames, its credit allows %0d",
          admitted_words,
          ticks_done - start_ticks + 1,
          allowed
          ));
    info($sformatf("coop: queue 104 admitted %0d words so far", admitted_words));
    wait_ticks(1);
  end
  check(env.coop.rejected[REASON_RATE_EXCEEDED] > 0, "queue 104 saw rate exceeded");
  coop_drain();
  check(env.coop.credit_checks > 0, "fronthaul words checked against credit");
  coop_expect_targets(16);
endtask

// Return whether region q101 lies under a quiet slice of the frame on every channel
function automatic bit coop_windowed(longint unsigned frame);
  for (int c = 0; c < NUM_CHANNELS; c++) if (!model.has_slice(c, frame)) return 0;
  return 1;
endfunction

// Give the ns from now to a word of a frame
function automatic longint coop_ns_until(longint unsigned frame, int unsigned word);
  longint target;
  target = longint'(absolute_word(frame, word)) -
      longint'(absolute_word(current_frame, word_count));
  return target * FRAME_NS / longint'(FRAME_WORDS);
endfunction

// A quiet window that meets a region's footprint head but not its payload blocks the region. The
// windows come every second frame, the fewest frames WINDOW_CAPACITY allows beside the assured
// queues. Requests due in the first open frame are refused as blocked when that frame holds a
// window and admitted there otherwise, and requests due at the horizon are booked in the latest
// frame between two windows.
task automatic test_coop_window();
  localparam int unsigned PERIOD = 2;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned REQUESTS = 3;
  localparam int unsigned REGION_OFFSET = 12_000;
  int unsigned queues[$];
  int unsigned head;
  longint unsigned frame;
  longint unsigned booked;
  bit windowed;
  bit expected;
  longint due_ns;
  int unsigned blocked_rounds;
  int unsigned open_rounds;
  verdict_rec_t verdict;
  longint unsigned latency;
  coop_setup_moderate(queues);

  // Queue 101 of ONU 23 starts at word 12,000, and the window ends 10 words before it, inside
  // the footprint head
  head = env.tables.overhead_shadow(3) - env.tables.drift_margin_written;
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'(PERIOD), 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'(REGION_OFFSET - head - 100));
  reg_write(REG_DISCOVERY_LENGTH, 32'(head + 90));
  check(model.window_capacity_ok(), $sformatf(
        "model takes a window every %0d frames beside the assured queues", PERIOD));
  start_building();
  coop_load_time();

  // Wait until every candidate frame has its window planned
  wait_ticks(env.tables.map_lead + BOOKING_HORIZON);
  blocked_rounds = 0;
  open_rounds = 0;
  for (int r = 0; r < ROUNDS; r++) begin
    u_du.wait_safe();
    frame = model.last_built_frame() + 1;
    windowed = coop_windowed(frame);
    info($sformatf(
         "coop_window: requests due in frame %0d, %0s",
         frame,
         windowed ? "under a window" : "between two windows"
         ));
    due_ns = coop_ns_until(frame, REGION_OFFSET + 400);
    for (int i = 0; i < REQUESTS; i++) coop_post(101, 50, due_ns);
    for (int i = 0; i < REQUESTS; i++) coop_post(101, 50, longint'(BOOKING_HORIZON) * FRAME_NS);

    // Expect the first open frame only where it holds no window, and every booking beside one
    for (int i = 0; i < 2 * REQUESTS; i++) begin
      u_du.wait_verdict(verdict, latency);
      if (verdict.admit) begin
        booked = commit_verdict_frame(verdict);
        check(!model.has_slice(verdict.channel, booked), $sformatf(
              "tag %0d booked in channel %0d frame %0d, which holds a window",
              verdict.tag,
              verdict.channel,
              booked
              ));
      end
      if (i >= REQUESTS) continue;
      if (windowed) expected = !verdict.admit && verdict.reason == REASON_BLOCKED;
      else expected = verdict.admit && commit_verdict_frame(verdict) == frame;
      check(expected, $sformatf(
            "tag %0d due in frame %0d: verdict %016h", verdict.tag, frame, 64'(verdict)));
    end
    u_du.wait_all_verdicts();
    if (windowed) blocked_rounds++;
    else open_rounds++;
    wait_ticks(1);
  end
  check(blocked_rounds > 0 && open_rounds > 0, $sformatf(
        "%0d rounds due under a window and %0d between windows", blocked_rounds, open_rounds));
  coop_drain();
  expect_strobes();
  coop_expect_targets(ROUNDS * REQUESTS);
endtask

// Requests in flight when a DRIFT_MARGIN write reaches the cooperative path. A discovery window in
// every second frame ends three words into the footprint head of region q101 under the old margin
// of 4 and where that head starts under the new margin of 1. The occurrences of q101 between the
// windows are filled first, so under the old margin only blocked occurrences are left in time.
// Requests that arrive up to the change keep their old verdict or are refused as
// BLOCKING_CHANGED, the request port then waits for the new blocked bits, and the requests after
// it are admitted under the windows.
task automatic test_coop_margin();
  localparam int unsigned OLD_MARGIN = 4;
  localparam int unsigned NEW_MARGIN = 1;
  localparam int unsigned REGION_OFFSET = 12_000;
  localparam int unsigned WINDOW_LENGTH = 1000;
  localparam int unsigned STREAM_REQUESTS = 120;
  localparam int unsigned STREAM_GAP = 16;
  localparam int unsigned CLOSED_LIMIT = 2000;
  localparam longint DEADLINE_NS = 17 * FRAME_NS / 2;
  localparam int unsigned PERIOD = 2;
  localparam int unsigned REGION_WORDS = 800;
  localparam int unsigned FILL_LIMIT = 16;
  int unsigned queues[$];
  int unsigned filled;
  verdict_rec_t verdict;
  longint unsigned latency;
  int unsigned profile_head;
  int unsigned window_end;
  int unsigned blocked_before;
  int unsigned admitted_before;
  longint unsigned tick_cycle;
  int unsigned starts_before;
  longint unsigned closed_first;
  longint unsigned closed_last;
  bit closed_seen;

  coop_setup_moderate(queues);
  reg_write(REG_DRIFT_MARGIN, OLD_MARGIN);
  profile_head = env.tables.overhead_shadow(3) - 2 * env.tables.drift_margin_written;
  window_end = REGION_OFFSET - profile_head - NEW_MARGIN;
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'(PERIOD), 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'(window_end - WINDOW_LENGTH));
  reg_write(REG_DISCOVERY_LENGTH, WINDOW_LENGTH);
  check(model.window_capacity_ok(), $sformatf(
        "model takes a window every %0d frames beside the assured queues", PERIOD));
  start_building();
  coop_load_time();
  start_host_drain();
  wait_ticks(env.tables.map_lead + BOOKING_HORIZON);

  // Fill the occurrences between the windows up to the latest the stream can reach. The stream
  // ends early in the next frame, so its deadlines stay a frame short of these.
  info("coop_margin: occurrences of q101 between the windows filled");
  wait_word(20_000);
  u_du.wait_safe();
  filled = 0;
  for (int i = 0; i < FILL_LIMIT; i++) begin
    coop_post(101, REGION_WORDS, DEADLINE_NS + FRAME_NS);
    u_du.wait_verdict(verdict, latency);
    if (!verdict.admit) break;
    filled++;
  end
  u_du.wait_all_verdicts();
  check(filled > 0 && !verdict.admit && verdict.reason == REASON_BLOCKED, $sformatf(
        "%0d occurrences of q101 filled before a request was refused as blocked, last verdict %016h",
        filled,
        64'(verdict)
        ));

  // Expect q101 blocked under the old margin
  info("coop_margin: q101 blocked under a margin of 4");
  blocked_before = env.coop.rejected[REASON_BLOCKED];
  for (int i = 0; i < 3; i++) coop_post(101, 4, DEADLINE_NS);
  u_du.wait_all_verdicts();
  check(env.coop.rejected[REASON_BLOCKED] == blocked_before + 3, $sformatf(
        "%0d of 3 requests of q101 refused as blocked", env.coop.rejected[REASON_BLOCKED] -
        blocked_before));

  // Stream requests across the tick that takes the new margin
  info("coop_margin: requests of q101 streamed across the tick that takes a margin of 1");
  check(word_count < 40_000, $sformatf("margin written in word %0d", word_count));
  reg_write(REG_DRIFT_MARGIN, NEW_MARGIN);
  admitted_before = env.coop.admitted;
  u_du.request_stall_cycles = {};
  u_du.blocking_changed_arrivals = {};
  u_du.blocking_change_tolerated = 1;
  wait_word(48_400);
  starts_before = frame_starts;
  tick_cycle = 0;
  for (int i = 0; i < STREAM_REQUESTS; i++) begin
    coop_post(101, 4, DEADLINE_NS);
    wait_core(STREAM_GAP);
    if (tick_cycle == 0 && frame_starts != starts_before) tick_cycle = frame_start_cycle;
  end
  u_du.wait_all_verdicts();
  u_du.blocking_change_tolerated = 0;

  // Find the closed request port after the tick
  closed_seen = 0;
  closed_first = 0;
  closed_last = 0;
  foreach (u_du.request_stall_cycles[i]) begin
    if (tick_cycle == 0 || u_du.request_stall_cycles[i] < tick_cycle) continue;
    if (!closed_seen) begin
      closed_seen  = 1;
      closed_first = u_du.request_stall_cycles[i];
      closed_last  = closed_first;
    end else if (u_du.request_stall_cycles[i] == closed_last + 1) begin
      closed_last = u_du.request_stall_cycles[i];
    end
  end
  info($sformatf(
       "coop_margin: request port closed in core cycles %0d to %0d, %0d refused as BLOCKING_CHANGED, %0d admitted",
       closed_first,
       closed_last,
       u_du.blocking_changed_arrivals.size(),
       env.coop.admitted - admitted_before
       ));
  check(closed_seen && closed_last - closed_first < CLOSED_LIMIT, $sformatf(
        "request port closed for %0d cycles after the change, at most %0d allowed",
        closed_seen ? closed_last - closed_first + 1 : 0,
        CLOSED_LIMIT
        ));
  check(u_du.blocking_changed_arrivals.size() > 0,
        "requests in flight at the change refused as BLOCKING_CHANGED");
  foreach (u_du.blocking_changed_arrivals[i]) begin
    check(u_du.blocking_changed_arrivals[i] < closed_first, $sformatf(
          "request refused as BLOCKING_CHANGED arrived in cycle %0d, the port closed in cycle %0d",
          u_du.blocking_changed_arrivals[i],
          closed_first
          ));
  end
  check(env.coop.admitted > admitted_before, "requests of q101 admitted under a margin of 1");

  // Expect no change from a write of the margin already in force
  info("coop_margin: the margin in force written again");
  wait_ticks(1);
  wait_word(20_000);
  reg_write(REG_DRIFT_MARGIN, NEW_MARGIN);
  wait_word(48_400);
  for (int i = 0; i < STREAM_REQUESTS / 4; i++) begin
    coop_post(101, 4, DEADLINE_NS);
    wait_core(STREAM_GAP);
  end
  u_du.wait_all_verdicts();

  coop_drain();
  expect_strobes();
  coop_expect_targets(4);
endtask
