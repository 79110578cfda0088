// Timeline restart after a fallback commit

localparam int unsigned RESTART_FALLBACK_ONUS = 8;
localparam int unsigned RESTART_FALLBACK_QUEUES = 32;
localparam int unsigned RESTART_FALLBACK_BOOKED = 16;
localparam int unsigned RESTART_FALLBACK_OFFSET = 500;
localparam int unsigned RESTART_FALLBACK_SPACING = 1_400;
localparam int unsigned RESTART_FALLBACK_LENGTH = 300;
localparam int unsigned RESTART_FALLBACK_MAX_WORDS = 76;
localparam int unsigned RESTART_FALLBACK_SLACK = 2_000;
localparam int unsigned RESTART_FALLBACK_NORMAL_DEADLINE = 60_000;
localparam int unsigned RESTART_FALLBACK_WAIT = 6_000;

// Deadline before the normal header, in core cycles, within the placeholder lookups
localparam int unsigned RESTART_FALLBACK_EARLY_MIN = 30;
localparam int unsigned RESTART_FALLBACK_EARLY_MAX = 150;

// Core cycles before the fallback header at which the deadline round aims its restart
localparam int unsigned RESTART_FALLBACK_BEFORE_HEADER = 4;

// Round kinds: a restart a number of core cycles after the fallback commit, or at the deadline
localparam int RESTART_FALLBACK_AT_DEADLINE = -1;

int unsigned restart_fallback_channel;
longint unsigned restart_fallback_header;
longint unsigned restart_fallback_latency;
longint unsigned restart_fallback_after_deadline;
longint unsigned restart_fallback_stats[RESTART_FALLBACK_QUEUES];
longint unsigned restart_fallback_modelled[RESTART_FALLBACK_QUEUES];
longint unsigned restart_fallback_lost_words;
longint unsigned restart_fallback_modelled_lost;
int unsigned restart_fallback_commits;

// Count the events of one kind and identifier from a position on, as the host read them or as
// the model raised them
function automatic int unsigned restart_fallback_events(bit host, int unsigned from,
                                                        event_type_e kind, int unsigned id);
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

// Sum the events of one kind over the fronthaul queues
function automatic int unsigned restart_fallback_queue_events(bit host, int unsigned from,
                                                              event_type_e kind);
  int unsigned count;
  count = 0;
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) begin
    count += restart_fallback_events(host, from, kind, q);
  end
  return count;
endfunction

// Wait until the map of a frame on the test channel has shown its header, and give the core
// cycles from the frame start of its build
task automatic restart_fallback_header_time(longint unsigned frame, output longint unsigned cycles);
  longint unsigned tick_cycle;
  tick_cycle = env.builds.exists(frame) ? env.builds[frame].tick_cycle : frame_start_cycle;
  for (int i = 0; i < RESTART_FALLBACK_WAIT; i++) begin
    if (env.sinks[restart_fallback_channel].frames.exists(
            frame
        ) && env.sinks[restart_fallback_channel].frames[frame].normal_complete) begin
      break;
    end
    @(negedge clk_core);
  end
  check(env.sinks[restart_fallback_channel].frames.exists(frame
        ) && env.sinks[restart_fallback_channel].frames[frame].valid_seen, $sformatf(
        "restart_fallback: channel %0d map of frame %0d offered", restart_fallback_channel, frame));
  cycles = 0;
  if (!env.sinks[restart_fallback_channel].frames.exists(frame)) return;
  cycles = env.sinks[restart_fallback_channel].frames[frame].first_valid_cycle - tick_cycle;
endtask

// Book one request of each given queue into its occurrence in a frame, with a deadline that only
// that occurrence meets
task automatic restart_fallback_book(longint unsigned frame, int unsigned queues[$]);
  verdict_rec_t verdict;
  longint unsigned latency;
  int unsigned words;
  int unsigned admitted;
  u_du.wait_safe();
  foreach (queues[i]) begin
    words = $urandom_range(RESTART_FALLBACK_MAX_WORDS, 1);
    coop_post(queues[i], words, coop_ns_until(
              frame,
              RESTART_FALLBACK_OFFSET + RESTART_FALLBACK_SPACING * queues[i] + words +
                  RESTART_FALLBACK_SLACK
              ));
  end
  admitted = 0;
  foreach (queues[i]) begin
    u_du.wait_verdict(verdict, latency);
    if (verdict.admit && verdict.frame == rframe_t'(frame) &&
        verdict.channel == restart_fallback_channel) begin
      admitted++;
    end else begin
      info($sformatf(
           "restart_fallback: request of queue %0d not booked into frame %0d, verdict %016h",
           verdict.queue,
           frame,
           64'(verdict)
           ));
    end
  end
  u_du.wait_all_verdicts();
  check(admitted == queues.size(), $sformatf(
        "restart_fallback: %0d of %0d requests booked into channel %0d frame %0d",
        admitted,
        queues.size(),
        restart_fallback_channel,
        frame
        ));
endtask

// Pick the booked queues at random
function automatic void restart_fallback_pick(output int unsigned queues[$]);
  int unsigned all[$];
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) all.push_back(q);
  all.shuffle();
  queues = {};
  for (int i = 0; i < RESTART_FALLBACK_BOOKED; i++) queues.push_back(all[i]);
  queues.sort();
endfunction

// Read the granted bytes and deadline misses of one queue, and its words in flight
task automatic restart_fallback_read_queue(int unsigned queue, output longint unsigned granted,
                                           output int unsigned misses, output int unsigned flight);
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] last;
  reg_read(16'(TABLE_QUEUE_STATS + queue * 16), low);
  reg_read(16'(TABLE_QUEUE_STATS + queue * 16 + 4), high);
  reg_read(16'(TABLE_QUEUE_STATS + queue * 16 + 12), last);
  reg_read(16'(TABLE_QUEUE_STATE + queue * 16 + 4), flight);
  granted = {16'(high), low};
  misses  = last[31:16];
endtask

// Compare the words in flight of every fronthaul queue with the model
task automatic restart_fallback_check_flight(string label, string when);
  longint unsigned granted;
  int unsigned misses;
  int unsigned flight;
  int unsigned differ;
  differ = 0;
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) begin
    restart_fallback_read_queue(q, granted, misses, flight);
    if (flight == model.words_in_flight(q)) continue;
    differ++;
    info($sformatf(
         "%s: queue %0d holds %0d words in flight %s, model %0d",
         label,
         q,
         flight,
         when,
         model.words_in_flight(
             q
         )
         ));
  end
  check(differ == 0, $sformatf(
        "%s: words in flight of %0d queues equal to the model %s, %0d differ",
        label,
        RESTART_FALLBACK_QUEUES,
        when,
        differ
        ));
endtask

// Compare what each queue's granted bytes and deadline misses gained in the round with the
// model's gain, and the lost in-flight words, so that a round that differs does not carry into
// the rounds after it
task automatic restart_fallback_check_counters(string label);
  longint unsigned granted;
  int unsigned misses;
  int unsigned flight;
  longint unsigned modelled;
  bit [31:0] lost;
  int unsigned differ;
  differ = 0;
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) begin
    restart_fallback_read_queue(q, granted, misses, flight);
    modelled = model.granted_bytes[q];
    if (granted - restart_fallback_stats[q] != modelled - restart_fallback_modelled[q]) begin
      differ++;
      info($sformatf(
           "%s: queue %0d gained %0d granted bytes, model %0d",
           label,
           q,
           granted - restart_fallback_stats[q],
           modelled - restart_fallback_modelled[q]
           ));
    end
    restart_fallback_stats[q] = granted;
    restart_fallback_modelled[q] = modelled;
    if (flight != model.words_in_flight(q)) begin
      differ++;
      info($sformatf(
           "%s: queue %0d holds %0d words in flight, model %0d",
           label,
           q,
           flight,
           model.words_in_flight(
               q
           )
           ));
    end
  end
  check(differ == 0, $sformatf(
        "%s: granted bytes and words in flight of %0d queues equal to the model, %0d differ",
        label,
        RESTART_FALLBACK_QUEUES,
        differ
        ));

  // Compare the lost in-flight words
  reg_read(16'(TABLE_REPORT_COUNTERS + 3 * 4), lost);
  check(lost - restart_fallback_lost_words == model.report_counter(3
        ) - restart_fallback_modelled_lost, $sformatf(
        "%s: %0d in-flight words counted lost, model %0d",
        label,
        lost - restart_fallback_lost_words,
        model.report_counter(
            3
        ) - restart_fallback_modelled_lost
        ));
  restart_fallback_lost_words = lost;
  restart_fallback_modelled_lost = model.report_counter(3);
endtask

// Compare the deadline misses each booked queue counts with its events and the model
task automatic restart_fallback_check_misses(string label, int unsigned queues[$],
                                             int unsigned misses_before[$],
                                             int unsigned modelled_before[$]);
  longint unsigned granted;
  int unsigned misses;
  int unsigned flight;
  int unsigned differ;
  differ = 0;
  foreach (queues[i]) begin
    restart_fallback_read_queue(queues[i], granted, misses, flight);
    if (misses - misses_before[i] == model.queue_deadline_misses(
            queues[i]
        ) - modelled_before[i]) begin
      continue;
    end
    differ++;
    info($sformatf(
         "%s: queue %0d counts %0d more deadline misses, model %0d",
         label,
         queues[i],
         misses - misses_before[i],
         model.queue_deadline_misses(
             queues[i]
         ) - modelled_before[i]
         ));
  end
  check(differ == 0, $sformatf(
        "%s: deadline misses of %0d booked queues equal to the model, %0d differ",
        label,
        queues.size(),
        differ
        ));
endtask

// Compare the events of the round with the model, queue by queue for the booking events
task automatic restart_fallback_check_events(string label, int unsigned host_from,
                                             int unsigned model_from, bit committed);
  event_type_e kinds[$];
  int unsigned ids[$];
  int unsigned seen;
  int unsigned expected;
  int unsigned seen_lost;
  int unsigned seen_misses;
  int unsigned seen_flight;
  int unsigned model_lost;
  int unsigned model_misses;
  string differences;

  // Compare the map and restart events
  kinds = {EVT_MAP_FALLBACK, EVT_MAP_LOST, EVT_BUILD_OVERRUN, EVT_TIMELINE_RESTART};
  ids   = {restart_fallback_channel, restart_fallback_channel, restart_fallback_channel, 0};
  foreach (kinds[k]) begin
    seen = restart_fallback_events(1, host_from, kinds[k], ids[k]);
    expected = restart_fallback_events(0, model_from, kinds[k], ids[k]);
    check(seen == expected, $sformatf(
          "%s: %0d %s of id %0d read, model %0d", label, seen, kinds[k].name(), ids[k], expected));
  end

  // Name each queue whose booking events differ
  differences = "";
  kinds = {EVT_DEADLINE_MISS, EVT_BOOKING_LOST, EVT_INFLIGHT_LOST};
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) begin
    foreach (kinds[k]) begin
      seen = restart_fallback_events(1, host_from, kinds[k], q);
      expected = restart_fallback_events(0, model_from, kinds[k], q);
      if (seen == expected) continue;
      differences = $sformatf("%s, queue %0d %0d %s read, model %0d", differences, q, seen,
                              kinds[k].name(), expected);
    end
  end
  seen_misses = restart_fallback_queue_events(1, host_from, EVT_DEADLINE_MISS);
  seen_lost = restart_fallback_queue_events(1, host_from, EVT_BOOKING_LOST);
  seen_flight = restart_fallback_queue_events(1, host_from, EVT_INFLIGHT_LOST);
  model_misses = restart_fallback_queue_events(0, model_from, EVT_DEADLINE_MISS);
  model_lost = restart_fallback_queue_events(0, model_from, EVT_BOOKING_LOST);
  check(differences == "", $sformatf(
        "%s: %0d EVT_DEADLINE_MISS, %0d EVT_BOOKING_LOST and %0d EVT_INFLIGHT_LOST read, model %0d, %0d and %0d%s",
        label,
        seen_misses,
        seen_lost,
        seen_flight,
        model_misses,
        model_lost,
        restart_fallback_queue_events(
            0, model_from, EVT_INFLIGHT_LOST
        ),
        differences
        ));

  // Expect the model to follow the Map emission section
  check(
      model_misses == RESTART_FALLBACK_BOOKED && model_lost ==
        (committed ? RESTART_FALLBACK_BOOKED : 0),
      $sformatf(
      "%s: the model raises %0d EVT_DEADLINE_MISS and %0d EVT_BOOKING_LOST for %0d booked records of a %s",
      label,
      model_misses,
      model_lost,
      RESTART_FALLBACK_BOOKED,
      committed ? "committed fallback" : "map cut before its commit"
      ));
endtask

// Book 16 queues into frame F, cut the build of F with a deadline inside its placeholder lookups,
// and restart the timeline a given number of core cycles after the fallback commit, or at the
// deadline before the fallback header. Then build a few frames of the new timeline and compare
// events and counters with the model.
task automatic restart_fallback_round(int unsigned round, int target, int unsigned reset_words);
  longint unsigned frame;
  longint unsigned tick_cycle;
  longint unsigned header;
  longint unsigned commit_cycle;
  longint unsigned drop_cycle;
  longint unsigned dropped;
  longint unsigned aim;
  int unsigned deadline;
  int unsigned queues[$];
  int unsigned misses_before[$];
  int unsigned modelled_before[$];
  int unsigned host_from;
  int unsigned model_from;
  longint unsigned granted;
  int unsigned misses;
  int unsigned flight;
  bit committed;
  bit normal;
  string when;
  string label;

  when = (target == RESTART_FALLBACK_AT_DEADLINE) ? "at the deadline" :
      $sformatf("%0d core cycles after the fallback commit", target);
  label = $sformatf("restart_fallback round %0d, restart %s", round, when);

  // Book into the frame after the next build
  restart_fallback_pick(queues);
  frame = model.last_built_frame() + 2;
  restart_fallback_book(frame, queues);
  foreach (queues[i]) begin
    restart_fallback_read_queue(queues[i], granted, misses, flight);
    misses_before.push_back(misses);
    modelled_before.push_back(model.queue_deadline_misses(queues[i]));
  end
  host_drain_once();
  host_from  = host_events.size();
  model_from = model.events.size();

  // Shorten the deadline once the map before F has committed
  wait_ticks(1);
  restart_fallback_header_time(frame - 1, header);
  deadline = int'(restart_fallback_header) -
      $urandom_range(RESTART_FALLBACK_EARLY_MAX, RESTART_FALLBACK_EARLY_MIN);
  info($sformatf(
       "%s: 16 queues booked into frame %0d, header of frame %0d at %0d cycles, deadline %0d, reset of %0d words",
       label,
       frame,
       frame - 1,
       header,
       deadline,
       reset_words
       ));
  reg_write(REG_MAP_DEADLINE, deadline);

  // Build F and stop building, so that the new timeline waits for the normal deadline
  wait_ticks(1);
  check(model.last_built_frame() == frame, $sformatf(
        "%s: the model built frame %0d, %0d expected", label, model.last_built_frame(), frame));
  tick_cycle = env.builds.exists(frame) ? env.builds[frame].tick_cycle : frame_start_cycle;
  set_enable(0);

  // Restart at the deadline, timed by the fallback headers of earlier rounds
  if (target == RESTART_FALLBACK_AT_DEADLINE) begin
    aim = tick_cycle + deadline + restart_fallback_after_deadline - RESTART_FALLBACK_BEFORE_HEADER;
    drop_cycle = aim - restart_fallback_latency;
    dropped = span_max(drop_cycle, core_cycle);
    restart_at(drop_cycle, 0, reset_words);
    committed = restart_fallback_events(0, model_from, EVT_MAP_FALLBACK, restart_fallback_channel) >
        0;
    info($sformatf(
         "%s: the core saw the restart %0d cycles after the deadline, the fallback %s before it",
         label,
         longint'(restart_cycle) - longint'(tick_cycle + deadline),
         committed ? "committed" : "did not commit"
         ));
  end else begin

    // Find the fallback commit of F
    committed = 0;
    normal = 0;
    commit_cycle = 0;
    while (core_cycle < tick_cycle + deadline + RESTART_FALLBACK_WAIT) begin
      @(negedge clk_core);
      if (!env.sinks[restart_fallback_channel].frames.exists(frame)) continue;
      if (env.sinks[restart_fallback_channel].frames[frame].fallback_complete) begin
        committed = 1;
        commit_cycle = core_cycle;
        break;
      end
      if (env.sinks[restart_fallback_channel].frames[frame].normal_complete) begin
        normal = 1;
        break;
      end
    end
    check(committed, $sformatf(
          "%s: channel %0d fallback of frame %0d committed, %s",
          label,
          restart_fallback_channel,
          frame,
          normal ? "the normal map committed before the deadline" : "nothing committed"
          ));
    if (committed) begin
      restart_fallback_after_deadline = commit_cycle - (tick_cycle + deadline);
      info($sformatf(
           "%s: fallback header taken %0d cycles after the frame start, %0d after the deadline",
           label,
           commit_cycle - tick_cycle,
           restart_fallback_after_deadline
           ));
    end else begin
      commit_cycle = core_cycle;
    end

    // Drop the pin so that the core sees the restart the target number of cycles later
    drop_cycle = commit_cycle + longint'(target) - restart_fallback_latency;
    if (longint'(drop_cycle) <= longint'(commit_cycle)) drop_cycle = commit_cycle + 1;
    dropped = span_max(drop_cycle, core_cycle);
    restart_at(drop_cycle, 0, reset_words);
    info($sformatf(
         "%s: the core saw the restart %0d cycles after the fallback commit",
         label,
         restart_cycle - commit_cycle
         ));
  end
  restart_fallback_latency = restart_cycle - dropped;
  if (committed) restart_fallback_commits++;
  u_host.tick_guard = 1;

  // Build the new timeline until sealed words not refunded are cleared as lost, two frames after
  // the frame of its first build
  reg_write(REG_MAP_DEADLINE, RESTART_FALLBACK_NORMAL_DEADLINE);
  coop_load_time();
  set_enable(1);
  wait_ticks(1);
  wait_core(BUILD_BUDGET);
  restart_fallback_check_flight(label, "after the first build of the new timeline");
  wait_ticks(env.tables.map_lead + 2);

  // Let the last build raise its events, which the model raised at its tick
  wait_core(BUILD_BUDGET);
  host_drain_once();

  // Compare the events and counters with the model
  restart_fallback_check_events(label, host_from, model_from, committed);
  restart_fallback_check_misses(label, queues, misses_before, modelled_before);
  restart_fallback_check_counters(label);
endtask

// Eight ONUs with 32 fronthaul queues, four per ONU, each with one fronthaul entry in every frame
// on the test channel. In each round 16 queues book one request into frame F, the map deadline of
// the build of F falls inside its placeholder lookups, and the framer takes the fallback header at
// once. A word reset of 2 to 5 words then restarts the timeline about 20, 65 or 180 core cycles
// after the fallback commit, or at the deadline before the fallback header. Every record of a
// committed fallback must raise one EVT_DEADLINE_MISS and one EVT_BOOKING_LOST and be refunded
// against its sealed words, so that no EVT_INFLIGHT_LOST follows in the new timeline.
// +restart_channel gives the channel, +restart_lead the map lead and +restart_rounds the number of
// rounds, whose kinds repeat.
task automatic test_restart_fallback();
  int unsigned lead;
  int unsigned rounds;
  int unsigned onu;
  int unsigned settle;
  int unsigned queues[$];
  bit [1:0] channels;
  bit [31:0] data;
  longint unsigned granted;
  int unsigned misses;
  int unsigned flight;
  longint unsigned calibration;
  int targets[$];
  int target;
  bit held;

  if (!$value$plusargs("restart_channel=%d", restart_fallback_channel))
    restart_fallback_channel = 0;
  if (!$value$plusargs("restart_lead=%d", lead)) lead = 2;
  if (!$value$plusargs("restart_rounds=%d", rounds)) rounds = 4;
  check(restart_fallback_channel < NUM_CHANNELS, $sformatf(
        "restart_fallback: channel %0d of %0d", restart_fallback_channel, NUM_CHANNELS));
  channels = 2'(1 << restart_fallback_channel);
  info($sformatf(
       "restart_fallback: channel %0d, map lead %0d, %0d rounds",
       restart_fallback_channel,
       lead,
       rounds
       ));

  // Write the ONUs, queues and entries
  setup_profiles();
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  reg_write(REG_MAP_LEAD, 32'(lead));
  for (int o = 0; o < RESTART_FALLBACK_ONUS; o++) add_random_onu(o, o % 4, channels);
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) begin
    onu = q / 4;
    add_queue(q, onu, TIER_FRONTHAUL, policy_of(channels, q), 1, 0, 32_000, 0, 4000, 0);
    env.coop.add_queue(q);
    add_periodic(restart_fallback_channel, q, PERIODIC_FRONTHAUL, q, onu,
                 RESTART_FALLBACK_OFFSET + RESTART_FALLBACK_SPACING * q, RESTART_FALLBACK_LENGTH);
  end
  start_building();
  start_host_drain();
  coop_load_time();

  // Let the first EqD updates of the ONUs end their admission holds
  settle = 0;
  do begin
    wait_ticks(1);
    settle++;
    held = !model.eqd_settled();
    for (int o = 0; o < RESTART_FALLBACK_ONUS; o++) begin
      if (model.eqd_hold[restart_fallback_channel][o]) held = 1;
    end
  end while (held && settle < 8);
  check(!held, "restart_fallback: the EqD of every ONU settled");

  // Measure the header of a normal map with 16 booked records
  restart_fallback_pick(queues);
  calibration = model.last_built_frame() + 2;
  restart_fallback_book(calibration, queues);
  wait_ticks(2);
  restart_fallback_header_time(calibration, restart_fallback_header);
  info($sformatf(
       "restart_fallback: header of frame %0d with 16 booked records %0d cycles after its frame start",
       calibration,
       restart_fallback_header
       ));
  check(restart_fallback_header > RESTART_FALLBACK_EARLY_MAX + 1000, $sformatf(
        "restart_fallback: header %0d cycles after the frame start", restart_fallback_header));

  // Let the bursts of that frame arrive
  wait_ticks(lead + 2);

  // Start the counters from here
  restart_fallback_latency = 10;
  restart_fallback_after_deadline = 10;
  restart_fallback_commits = 0;
  reg_read(16'(TABLE_REPORT_COUNTERS + 3 * 4), data);
  restart_fallback_lost_words = data;
  restart_fallback_modelled_lost = model.report_counter(3);
  for (int q = 0; q < RESTART_FALLBACK_QUEUES; q++) begin
    restart_fallback_read_queue(q, granted, misses, flight);
    restart_fallback_stats[q] = granted;
    restart_fallback_modelled[q] = model.granted_bytes[q];
  end

  // Run the rounds, the restart at the deadline last in each group of four, timed by the others
  targets = {20, 65, 180, RESTART_FALLBACK_AT_DEADLINE};
  for (int r = 0; r < rounds; r++) begin
    target = targets[r%4];
    if (target != RESTART_FALLBACK_AT_DEADLINE) target += $urandom_range(6, 0) - 3;
    restart_fallback_round(r, target, $urandom_range(5, 2));
  end

  reg_read(REG_EVENT_STATUS, data);
  check(data[31:16] == 0, $sformatf("%0d events dropped by the event FIFO", data[31:16]));
  expect_outcomes(4, restart_fallback_commits, 0);
  expect_strobes();
endtask
