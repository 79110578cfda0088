// Fallback and lost map booking events test

localparam int unsigned FALLBACK_FIRST_QUEUE = 100;
localparam int unsigned FALLBACK_FIRST_ONU = 16;
localparam int unsigned FALLBACK_REGION_START = 21_000;
localparam int unsigned FALLBACK_REGION_END = 48_400;
localparam int unsigned FALLBACK_DEADLINE = 30_000;
localparam int unsigned FALLBACK_MIN_WORDS = 20;
localparam int unsigned FALLBACK_MAX_WORDS = 150;
localparam int unsigned FALLBACK_WARM_FRAMES = 10;
localparam int unsigned FALLBACK_SPACING = 2;

// Core cycles after the map deadline, and after the next frame start, at which a held beat is taken
localparam int unsigned FALLBACK_RELEASE = 5_000;
localparam int unsigned FALLBACK_LOST_RELEASE = 8_000;

// Ways the framer cuts a map: held from its header or at its last beat, past the deadline or past
// the next tick
localparam int unsigned FALLBACK_CUT_KINDS = 4;

typedef struct {
  int unsigned channel;
  longint unsigned frame;
  int unsigned kind;
} fallback_cut_t;

function automatic string fallback_cut_name(int unsigned kind);
  case (kind)
    0: return "fallback held from its header";
    1: return "fallback held at its last beat";
    2: return "lost map held from its header";
    default: return "lost map held at its last beat";
  endcase
endfunction

// Hold the map just built on one channel so that it ends as a fallback or is lost
task automatic fallback_cut(int unsigned round, ref fallback_cut_t cuts[$]);
  fallback_cut_t   cut;
  longint unsigned release_cycle;
  cut.kind = round % FALLBACK_CUT_KINDS;
  cut.channel = (round / FALLBACK_CUT_KINDS) % NUM_CHANNELS;
  cut.frame = model.last_built_frame();
  release_cycle = frame_start_cycle + FALLBACK_DEADLINE + FALLBACK_RELEASE;
  if (cut.kind >= 2) release_cycle = frame_start_cycle + FRAME_CORE_CYCLES + FALLBACK_LOST_RELEASE;
  if (cut.kind % 2 == 0) env.sinks[cut.channel].hold_map(cut.frame, release_cycle);
  else env.sinks[cut.channel].hold_last(cut.frame, 0, 0, release_cycle);
  info($sformatf(
       "fallback_bookings: channel %0d frame %0d, %s until core cycle %0d",
       cut.channel,
       cut.frame,
       fallback_cut_name(
           cut.kind
       ),
       release_cycle
       ));
  cuts.push_back(cut);
endtask

// Give the fronthaul records with bookings in the model's map of a frame
function automatic void fallback_booked(int unsigned channel, longint unsigned frame,
                                        output map_grant_t grants[$]);
  bit [63:0] records[$];
  map_grant_t grant;
  grants = {};
  model.get_map(channel, 32'(frame), records);
  foreach (records[i]) begin
    if (records[i][63:60] != MAP_GRANT) continue;
    grant = map_grant_t'(records[i]);
    if (grant.flags.fronthaul) grants.push_back(grant);
  end
endfunction

function automatic bit [39:0] fallback_key(bit [7:0] kind, bit [15:0] id, bit [15:0] frame);
  return {kind, id, frame};
endfunction

// Compare every event the host read with the model's, as multisets of type and identifier
task automatic fallback_check_all_events();
  int unsigned seen[bit [23:0]];
  int unsigned expected[bit [23:0]];
  bit [23:0] key;
  foreach (host_events[i]) begin
    key = {host_events[i].kind, host_events[i].id};
    seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
  end
  foreach (model.events[i]) begin
    key = {8'(model.events[i].kind), 16'(model.events[i].id)};
    expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
  end
  foreach (expected[k]) begin
    if (!seen.exists(k)) seen[k] = 0;
  end
  foreach (seen[k]) begin
    check(expected.exists(k) && expected[k] == seen[k], $sformatf(
          "event type 0x%02h identifier %0d read %0d times, model %0d",
          k[23:16],
          k[15:0],
          seen[k],
          expected.exists(
              k
          ) ? expected[k] : 0
          ));
  end
  info($sformatf(
       "fallback_bookings: %0d events read, model %0d", host_events.size(), model.events.size()));
endtask

// Expect one EVT_DEADLINE_MISS and one EVT_BOOKING_LOST for the record's queue and frame per
// fronthaul record with bookings of every fallback or lost map. The specification orders neither
// the two events of a record nor the records of a map, so each map's events are compared as a
// multiset. A map whose events differ is reported with the queues and start words of its records.
task automatic fallback_check_events(fallback_cut_t cuts[$]);
  int unsigned seen[bit [39:0]];
  bit accounted[bit [39:0]];
  bit [7:0] first_kind[bit [31:0]];
  int unsigned wanted[int unsigned];
  string words[int unsigned];
  map_grant_t grants[$];
  elw_tb_frame_maps maps;
  string label;
  string differences;
  bit [39:0] miss_key;
  bit [39:0] lost_key;
  int unsigned read_misses;
  int unsigned read_lost;
  int unsigned records;
  int unsigned largest;
  int unsigned early_booked;
  int unsigned miss_first;
  int unsigned lost_first;

  // Count the booking events the host read, and which event of each queue and frame came first
  miss_first = 0;
  lost_first = 0;
  foreach (host_events[i]) begin
    if (host_events[i].kind != EVT_DEADLINE_MISS && host_events[i].kind != EVT_BOOKING_LOST)
      continue;
    miss_key = fallback_key(host_events[i].kind, host_events[i].id, host_events[i].frame);
    seen[miss_key] = seen.exists(miss_key) ? seen[miss_key] + 1 : 1;
    if (first_kind.exists({host_events[i].id, host_events[i].frame})) continue;
    first_kind[{host_events[i].id, host_events[i].frame}] = host_events[i].kind;
    if (host_events[i].kind == EVT_DEADLINE_MISS) miss_first++;
    else lost_first++;
  end

  // Check each map that did not commit normally
  records = 0;
  largest = 0;
  early_booked = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    foreach (env.sinks[c].frames[f]) begin
      maps = env.sinks[c].frames[f];
      if (!maps.finalized || maps.outcome == COMMIT_NORMAL) continue;
      check(model.has_map(c, 32'(f)), $sformatf("model keeps the map of channel %0d frame %0d", c, f
            ));
      fallback_booked(c, f, grants);
      records += grants.size();
      if (grants.size() > largest) largest = grants.size();
      label = (maps.outcome == COMMIT_FALLBACK) ? "fallback" : "lost map";
      foreach (cuts[i]) begin
        if (cuts[i].channel != c || cuts[i].frame != f) continue;
        label = fallback_cut_name(cuts[i].kind);
        if (cuts[i].kind == 0 && grants.size() > 0) early_booked++;
      end

      // Gather the records of each queue
      wanted.delete();
      words.delete();
      foreach (grants[i]) begin
        if (!wanted.exists(grants[i].queue)) begin
          wanted[grants[i].queue] = 0;
          words[grants[i].queue]  = "";
        end
        wanted[grants[i].queue]++;
        words[grants[i].queue] = $sformatf("%s %0d", words[grants[i].queue], grants[i].start_word);
      end

      // Name every queue whose events differ from its records
      differences = "";
      read_misses = 0;
      read_lost   = 0;
      foreach (wanted[q]) begin
        miss_key = fallback_key(EVT_DEADLINE_MISS, 16'(q), 16'(f));
        lost_key = fallback_key(EVT_BOOKING_LOST, 16'(q), 16'(f));
        if (!seen.exists(miss_key)) seen[miss_key] = 0;
        if (!seen.exists(lost_key)) seen[lost_key] = 0;
        accounted[miss_key] = 1;
        accounted[lost_key] = 1;
        read_misses += seen[miss_key];
        read_lost += seen[lost_key];
        if (seen[miss_key] == wanted[q] && seen[lost_key] == wanted[q]) continue;
        differences = $sformatf(
            "%s, queue %0d with %0d records at word%s, %0d EVT_DEADLINE_MISS and %0d EVT_BOOKING_LOST read",
            differences,
            q,
            wanted[q],
            words[q],
            seen[miss_key],
            seen[lost_key]
        );
      end
      label = $sformatf(
          "channel %0d frame %0d, %s, %0d booked records, %0d EVT_DEADLINE_MISS and %0d EVT_BOOKING_LOST read",
          c,
          f,
          label,
          grants.size(),
          read_misses,
          read_lost
      );
      check(differences == "", {label, differences});
      if (differences == "") info({"fallback_bookings: ", label});
    end
  end

  // Expect no booking event of any other map
  foreach (seen[k]) begin
    if (accounted.exists(k) || seen[k] == 0) continue;
    check(0, $sformatf(
          "frame %0d queue %0d: %0d events of type 0x%02h read, no fallback or lost map holds a booked record of the queue",
          k[15:0],
          k[31:16],
          seen[k],
          k[39:32]
          ));
  end
  check(records == model.event_count(EVT_BOOKING_LOST) && records == model.event_count(
        EVT_DEADLINE_MISS), $sformatf(
        "%0d booked records in fallback and lost maps, model raised %0d EVT_BOOKING_LOST and %0d EVT_DEADLINE_MISS",
        records,
        model.event_count(
            EVT_BOOKING_LOST
        ),
        model.event_count(
            EVT_DEADLINE_MISS
        )
        ));
  info($sformatf(
       "fallback_bookings: %0d booked records in fallback and lost maps, at most %0d in one map, EVT_DEADLINE_MISS read first for %0d queues and frames, EVT_BOOKING_LOST first for %0d",
       records,
       largest,
       miss_first,
       lost_first
       ));
  check(largest > 8, $sformatf(
        "%0d booked records in the fullest cut map, more than 8 expected", largest));
  check(early_booked > 0, $sformatf(
        "%0d fallbacks cut at their header held booked records", early_booked));
endtask

// Compare the deadline misses of every fronthaul queue's statistics with the model
task automatic fallback_check_misses(int unsigned queues[$]);
  int unsigned misses;
  int unsigned total;
  total = 0;
  foreach (queues[i]) begin
    coop_read_misses(queues[i], misses);
    total += misses;
    check(misses == model.queue_deadline_misses(queues[i]), $sformatf(
          "queue %0d counts %0d deadline misses, model %0d",
          queues[i],
          misses,
          model.queue_deadline_misses(
              queues[i]
          )
          ));
  end
  info($sformatf(
       "fallback_bookings: %0d deadline misses counted over %0d fronthaul queues",
       total,
       queues.size()
       ));
endtask

// Many fronthaul entries of periods 1, 2 and 4 frames, dense requests with short deadlines and a
// short map lead, so that most maps carry many fronthaul records with bookings. The framer cuts
// some maps into fallbacks and loses others, from their header or at their last beat. Every event
// and every queue's deadline misses are compared with the model.
task automatic test_fallback_bookings();
  int unsigned entries;
  int unsigned onus;
  int unsigned queue_count;
  int unsigned lead;
  int unsigned rounds;
  int unsigned requests;
  int unsigned queues[$];
  int unsigned eligible[TB_CHANNELS][$];
  int unsigned next_entry[TB_CHANNELS];
  int unsigned onu;
  int unsigned queue;
  int unsigned queue_onu[int unsigned];
  bit [1:0] channels;
  int unsigned home;
  int unsigned slot;
  int unsigned period_log2;
  int unsigned fallbacks;
  int unsigned losses;
  int unsigned round;
  bit [31:0] data;
  fallback_cut_t cuts[$];

  // Take the population from the plusargs
  if (!$value$plusargs("fallback_entries=%d", entries)) entries = 24;
  if (!$value$plusargs("fallback_onus=%d", onus)) onus = 12;
  if (!$value$plusargs("fallback_queues=%d", queue_count)) queue_count = 24;
  if (!$value$plusargs("fallback_lead=%d", lead)) lead = 2;
  if (!$value$plusargs("fallback_rounds=%d", rounds)) rounds = 8;
  if (!$value$plusargs("fallback_requests=%d", requests)) requests = 60;
  info($sformatf(
       "fallback_bookings: %0d fronthaul entries per channel for %0d queues of %0d ONUs, map lead %0d, %0d requests per frame, %0d cut maps",
       entries,
       queue_count,
       onus,
       lead,
       requests,
       rounds
       ));
  check(onus > 0 && onus <= queue_count && queue_count <= FH_QUEUES, "fronthaul queues and ONUs");

  setup_basic();
  reg_write(REG_MAP_DEADLINE, FALLBACK_DEADLINE);
  reg_write(REG_MAP_LEAD, lead);
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));

  // Give each ONU a contiguous range of fronthaul queues
  for (int k = 0; k < queue_count; k++) begin
    queue = FALLBACK_FIRST_QUEUE + k;
    onu   = FALLBACK_FIRST_ONU + k * onus / queue_count;
    if (k == 0 || onu != FALLBACK_FIRST_ONU + (k - 1) * onus / queue_count) begin
      add_random_onu(onu, onu % 4, channels_of(onu));
    end
    coop_add_queue(queue, onu, 4000, 32_000);
    queues.push_back(queue);
    queue_onu[queue] = onu;
    channels = channels_of(onu);
    for (int c = 0; c < NUM_CHANNELS; c++) if (channels[c]) eligible[c].push_back(queue);
  end

  // Lay the entries out after the fixed entries of setup_basic, in offset order
  slot = (FALLBACK_REGION_END - FALLBACK_REGION_START) / entries;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    next_entry[c] = 0;
    for (int o = 0; o < 4; o++) begin
      home = (channels_of(o) == 2'b10) ? 1 : 0;
      if (home == c) next_entry[c]++;
    end
    check(entries <= FH_REGIONS_PER_QUEUE * eligible[c].size(), $sformatf(
          "%0d entries on channel %0d fit %0d queues", entries, c, eligible[c].size()));
    for (int i = 0; i < entries; i++) begin
      queue = eligible[c][i%eligible[c].size()];
      period_log2 = i % 3;
      add_periodic(c, next_entry[c] + i, PERIODIC_FRONTHAUL, queue, queue_onu[queue],
                   FALLBACK_REGION_START + i * slot, $urandom_range(slot - 100, slot / 2),
                   period_log2, (i / 3) % (1 << period_log2));
    end
  end

  host_drain_frames = 1;
  start_host_drain(1000);
  start_building();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.sinks[c].ready_mode = READY_RANDOM;
    env.sinks[c].ready_percent = 90;
  end
  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);

  // Book for some frames, then cut one map every few frames while the requests go on
  round = 0;
  for (int f = 0; f < FALLBACK_WARM_FRAMES + rounds * FALLBACK_SPACING; f++) begin
    if (f >= FALLBACK_WARM_FRAMES && (f - FALLBACK_WARM_FRAMES) % FALLBACK_SPACING == 0) begin
      fallback_cut(round, cuts);
      round++;
    end
    info($sformatf(
         "fallback_bookings: request frame %0d, %0d admitted so far", f + 1, env.coop.admitted));
    coop_random_requests(queues, requests, FALLBACK_MIN_WORDS, FALLBACK_MAX_WORDS, 2);
    wait_ticks(1);
  end
  wait_ticks(2);
  host_drain_once();

  // Check each cut map's outcome, then the events and counters
  fallbacks = 0;
  losses = 0;
  foreach (cuts[i]) begin
    if (cuts[i].kind < 2) fallbacks++;
    else losses++;
    check(env.sinks[cuts[i].channel].state(cuts[i].frame
          ).outcome == ((cuts[i].kind < 2) ? COMMIT_FALLBACK : COMMIT_LOST), $sformatf(
          "channel %0d frame %0d ends as a %s",
          cuts[i].channel,
          cuts[i].frame,
          (cuts[i].kind < 2) ? "fallback" : "lost map"
          ));
  end
  fallback_check_events(cuts);
  fallback_check_all_events();
  fallback_check_misses(queues);
  check_event_order("fallback_bookings", {EVT_MAP_FALLBACK, EVT_MAP_LOST});
  reg_read(REG_EVENT_STATUS, data);
  check(data[31:16] == 0, $sformatf("%0d events dropped by the event FIFO", data[31:16]));
  expect_outcomes(FALLBACK_WARM_FRAMES * NUM_CHANNELS, fallbacks, losses);
  expect_strobes();
  coop_expect_targets(FALLBACK_WARM_FRAMES * requests / 2);
endtask
