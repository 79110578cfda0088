// Assured service through EqD moves

localparam int unsigned EQD_ASSURED_PER_CHANNEL = 40;
localparam int unsigned EQD_ASSURED_WORDS = 60;
localparam int unsigned EQD_ASSURED_LOAD_ONU = 200;
localparam int unsigned EQD_ASSURED_LOAD_PER_CHANNEL = 4;
localparam int unsigned EQD_ASSURED_LOAD_WORDS = 16_000;
localparam int unsigned EQD_ASSURED_FILLER_ONU = 250;
localparam int unsigned EQD_ASSURED_FILLER_FIRST = 208;
localparam int unsigned EQD_ASSURED_FILLER_ENTRIES = 64;
localparam int unsigned EQD_ASSURED_ROUNDS = 16;
localparam int unsigned EQD_ASSURED_CROWDED_ROUND = 2;
localparam int unsigned EQD_ASSURED_PERIOD = 5;

// One large EqD move as the test wrote it and as the model took it
typedef struct {
  int unsigned channel;
  int unsigned onu;
  int words;
  int unsigned value;
  longint unsigned written_for;
  longint unsigned effective;
  bit taken;
  bit decided;
  bit held;
  longint unsigned held_in;
  bit lost;
  bit slice_after;
  bit served;
} eqd_assured_move_t;

// Find the frame whose model map carries an EqD update of an ONU to a value, from a frame on
function automatic bit eqd_assured_taken(int unsigned channel, int unsigned onu, int unsigned value,
                                         longint unsigned from, output longint unsigned frame);
  for (longint unsigned f = from; f <= from + BOOKING_HORIZON + MAX_LEAD; f++) begin
    elw_model_map built;
    if (!model.has_map(channel, f)) continue;
    built = model.maps[model.map_key(channel, f)];
    foreach (built.eqd[i]) begin
      if (int'(built.eqd[i].onu) == onu && int'(built.eqd[i].eqd) == value) begin
        frame = f;
        return 1;
      end
    end
  end
  return 0;
endfunction

// Find the committed map of the design that carries an EqD update, and its effective frame
function automatic bit eqd_assured_committed(
    int unsigned channel, int unsigned onu, int unsigned value, longint unsigned from,
    longint unsigned last, output longint unsigned frame, output longint unsigned effective);
  for (longint unsigned f = from; f <= last; f++) begin
    elw_tb_frame_maps maps;
    bit [63:0] records[$];
    if (!env.sinks[channel].frames.exists(f)) continue;
    maps = env.sinks[channel].frames[f];
    if (!maps.finalized || maps.outcome == COMMIT_LOST) continue;
    records = (maps.outcome == COMMIT_FALLBACK) ? maps.fallback : maps.normal;
    foreach (records[i]) begin
      map_eqd_t record;
      record = map_eqd_t'(records[i]);
      if (record.rec_type != MAP_EQD) continue;
      if (int'(record.onu) == onu && int'(record.eqd) == value) begin
        frame = f;
        effective = record.effective_frame;
        return 1;
      end
    end
  end
  return 0;
endfunction

// Write an assured queue with rates in whole words per frame and saturate its traffic
task automatic eqd_assured_queue(
    int unsigned queue, int unsigned onu, tier_e tier, channel_policy_e policy, int unsigned weight,
    int unsigned assured_words, int unsigned max_words, int unsigned burst_words);
  add_queue(queue, onu, tier, policy, weight, 0, burst_words, assured_words, max_words, 0, 1);
endtask

// Write the valid entries of an inactive ONU that set the service interval, and for interval 4
// fixed entries of it that count as used periodic entries and never reach a map
task automatic eqd_assured_fillers(int unsigned interval, int unsigned assured_on_first);
  service_entry_t entry;
  int unsigned fillers;
  int unsigned entries;
  onu_entry_t onu;

  fillers = 0;
  entries = 0;
  if (interval == 2) fillers = MAX_GRANTS + 8 - assured_on_first - EQD_ASSURED_LOAD_PER_CHANNEL;
  if (interval == 4) begin
    fillers = NUM_QUEUES - EQD_ASSURED_FILLER_FIRST;
    entries = EQD_ASSURED_FILLER_ENTRIES;
  end
  info($sformatf(
       "eqd_assured: %0d filler queues and %0d fixed entries of inactive ONU %0d",
       fillers,
       entries,
       EQD_ASSURED_FILLER_ONU
       ));

  // Leave the filler ONU inactive, so that its queues are never eligible
  onu = '0;
  write_onu(EQD_ASSURED_FILLER_ONU, onu);

  entry = '0;
  entry.valid = 1;
  entry.onu = EQD_ASSURED_FILLER_ONU;
  entry.tier = TIER_BEST_EFFORT;
  entry.policy = POLICY_CH0;
  entry.weight = 1;
  entry.burst_size = 8;
  entry.max_rate = 8 << RATE_FRAC_W;
  for (int unsigned q = 0; q < fillers; q++) begin
    write_service(EQD_ASSURED_FILLER_FIRST + q, entry);
  end

  // Space the fixed entries clear of each other and of the discovery windows
  for (int unsigned e = 0; e < entries; e++) begin
    add_periodic(0, e, PERIODIC_FIXED, EQD_ASSURED_FILLER_FIRST + e, EQD_ASSURED_FILLER_ONU,
                 20_000 + 200 * e, 8);
  end
endtask

// Pick a free assured ONU of a channel at random, served or not served in a frame as asked
function automatic int eqd_assured_pick(int unsigned channel, longint unsigned frame, bit served,
                                        int unsigned assured_onus[$], ref bit busy[NUM_ONUS]);
  int unsigned candidates[$];
  foreach (assured_onus[i]) begin
    int unsigned onu;
    bit [1:0] channels;
    onu = assured_onus[i];
    channels = channels_of(onu);
    if (busy[onu] || !channels[channel]) continue;
    if (model.update_waiting(channel, onu)) continue;
    if (model.served(onu, frame) != served) continue;
    candidates.push_back(onu);
  end
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size()-1, 0)];
endfunction

// Assured queues on ONUs that get large EqD moves in the frames that serve them, beside
// discovery windows every fifth frame and saturating load. +interval=1, 2 or 4 sets the service
// interval k with filler queues of an inactive ONU. Each round writes one move per channel for
// an ONU served in the next frame built, and in every other round one for an ONU not served in
// it. Some of those frames have a slice 2k frames later. One round writes MAX_EQD_PER_FRAME
// moves per channel. The fiber of each moved ONU steps by the move from the frame the model
// gives the update, so its bursts keep arriving on time. The maps, the effective frames, the
// EVT_EQD_UPDATE events and the assured rate over every 8-frame span are checked.
task automatic test_eqd_assured();
  int unsigned interval;
  int unsigned assured_onus[$];
  int unsigned per_channel[TB_CHANNELS];
  int unsigned onu;
  int unsigned swaps;
  int unsigned host_from;
  int unsigned model_from;
  int unsigned maps_before;
  int unsigned held;
  int unsigned slices_after;
  int unsigned pending;
  int unsigned lost;
  int picked;
  bit crowded;
  bit crowded_done;
  int unsigned crowded_moves;
  bit busy[NUM_ONUS];
  bit [1:0] channels;
  channel_policy_e policy;
  eqd_assured_move_t moves[$];
  eqd_assured_move_t move;
  longint unsigned frame;
  longint unsigned first_frame;
  longint unsigned last_frame;
  longint unsigned committed_frame;
  longint unsigned committed_effective;

  if (!$value$plusargs("interval=%d", interval)) interval = 1;
  check(interval == 1 || interval == 2 || interval == 4, $sformatf(
        "eqd_assured: service interval %0d asked, 1, 2 or 4 expected", interval));
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd8, 8'd0, 8'd4});
  start_host_drain();

  // Assured queues, one per ONU and numbered as the ONU, on ONUs of one channel each
  per_channel = '{default: 0};
  for (int unsigned o = 0; o < EQD_ASSURED_LOAD_ONU; o++) begin
    channels = channels_of(o);
    if (channels == 2'b11) continue;
    if (per_channel[channels[1]] == EQD_ASSURED_PER_CHANNEL) continue;
    per_channel[channels[1]]++;
    add_random_onu(o, o % NUM_PROFILES, channels);
    eqd_assured_queue(o, o, TIER_BEST_EFFORT, policy_of(channels, o), 1, EQD_ASSURED_WORDS,
                      4 * EQD_ASSURED_WORDS, 8 * EQD_ASSURED_WORDS);
    env.measure.add_assured(o, EQD_ASSURED_WORDS, env.tables.overhead_shadow(o % NUM_PROFILES));
    assured_onus.push_back(o);
  end
  env.measure.assured_quiet = 1;

  // Saturating non-assured load on other ONUs, which takes every word the assured pass leaves
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    policy = (c == 0) ? POLICY_CH0 : POLICY_CH1;
    for (int unsigned k = 0; k < EQD_ASSURED_LOAD_PER_CHANNEL; k++) begin
      onu = EQD_ASSURED_LOAD_ONU + EQD_ASSURED_LOAD_PER_CHANNEL * c + k;
      add_random_onu(onu, k, 2'(1 << c));
      eqd_assured_queue(onu, onu, TIER_NON_ASSURED, policy, 255, 0, EQD_ASSURED_LOAD_WORDS,
                        EQD_ASSURED_LOAD_WORDS);
    end
  end
  eqd_assured_fillers(interval, per_channel[0]);

  // Discovery windows of one frame every fifth frame
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'(EQD_ASSURED_PERIOD), 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd46_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd1500);
  check(model.shadow_interval() == interval, $sformatf(
        "eqd_assured: the tables give service interval %0d, %0d asked",
        model.shadow_interval(),
        interval
        ));
  check(model.window_capacity_limit() == WINDOW_FITS, $sformatf(
        "eqd_assured: WINDOW_CAPACITY judges %s, WINDOW_FITS expected",
        model.window_capacity_limit().name()
        ));

  swaps = model.commit_swaps;
  start_building();
  while (model.commit_swaps == swaps) wait_ticks(1);

  // Let the start-up EqD writes take effect and their maps commit
  while (!model.eqd_settled()) wait_ticks(1);
  frame = model.last_built_frame();
  wait_ticks(env.tables.map_lead + 2);
  first_frame = longint'(model.commit_swap_frame) + 2 * env.tables.map_lead + 8;
  if (frame + 1 > first_frame) first_frame = frame + 1;
  info($sformatf("eqd_assured: start-up EqD updates taken by the build of frame %0d", frame));

  // Require maps equal to the model's before the first move
  maps_before = env.maps_compared;
  check(checks_failed == 0 && maps_before > 0, $sformatf(
        "eqd_assured: %0d maps compared before the first EqD move, %0d failed checks",
        maps_before,
        checks_failed
        ));

  host_drain_once();
  host_from = host_events.size();
  model_from = model.events.size();
  busy = '{default: 0};
  crowded_done = 0;
  crowded_moves = 0;

  // Write the moves, one round per frame
  for (int unsigned round = 0; round < EQD_ASSURED_ROUNDS + 3 * interval + 4; round++) begin
    frame = model.next_frame();

    // Note the build that held a move, if the model held it before it took effect
    foreach (moves[i]) begin
      if (moves[i].decided || !model.assured_hold_of(moves[i].channel, moves[i].onu)) continue;
      moves[i].decided = 1;
      moves[i].held = 1;
      moves[i].held_in = model.last_built_frame();
    end

    // Step the fiber of each moved ONU from the frame the model gave its update
    foreach (moves[i]) begin
      string how;
      if (moves[i].taken) continue;
      if (!eqd_assured_taken(
              moves[i].channel,
              moves[i].onu,
              moves[i].value,
              moves[i].written_for,
              moves[i].effective
          )) begin
        continue;
      end
      moves[i].taken   = 1;
      moves[i].decided = 1;
      env.onus.step_fiber(moves[i].onu, moves[i].words, moves[i].effective);

      // Excuse a lost service only where the specification expects one
      moves[i].lost = model.served(moves[i].onu, moves[i].effective) &&
          !(moves[i].held && moves[i].effective == moves[i].held_in + interval);
      if (moves[i].lost) env.measure.excuse_assured(moves[i].onu, moves[i].effective);
      how = moves[i].held ? $sformatf("held in frame %0d", moves[i].held_in) : "not held";
      if (moves[i].lost) how = {how, ", loses a service"};
      info($sformatf(
           "eqd_assured: channel %0d ONU %0d move written for frame %0d takes effect in frame %0d, %s",
           moves[i].channel,
           moves[i].onu,
           moves[i].written_for,
           moves[i].effective,
           how
           ));
    end

    // Free an ONU once its latest move took effect 3k frames ago. The model's table changes only
    // when the map commits, so an ONU freed by an older move would get a new value computed from
    // the EqD before its latest update.
    foreach (moves[i]) begin
      busy[moves[i].onu] = !(moves[i].taken && moves[i].effective + 3 * interval < frame);
    end

    if (round < EQD_ASSURED_ROUNDS) begin

      // Crowd one frame without a slice on any channel with moves in service frames
      crowded = !crowded_done && round >= EQD_ASSURED_CROWDED_ROUND;
      for (int c = 0; c < NUM_CHANNELS; c++) if (model.has_slice(c, frame)) crowded = 0;
      crowded_done |= crowded;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned count;
        count = crowded ? MAX_EQD_PER_FRAME : 1;
        for (int unsigned m = 0; m < count + round % 2; m++) begin
          move.served = (m < count);
          picked = eqd_assured_pick(c, frame, move.served, assured_onus, busy);
          if (picked < 0) continue;
          if (crowded && move.served) crowded_moves++;
          move.channel = c;
          move.onu = picked;
          move.words = ((round + m) % 2 == 0 ? 1 : -1) *
              int'(env.tables.profile_active[picked % NUM_PROFILES].guard + 4 + $urandom_range(16,
                                                                                               0));
          move.value = model.eqd(c, picked) - move.words;
          move.written_for = frame;
          move.effective = 0;
          move.taken = 0;
          move.decided = 0;
          move.held = 0;
          move.held_in = 0;
          move.lost = 0;
          move.slice_after = model.has_slice(c, frame + 2 * interval);
          busy[picked] = 1;
          write_eqd(c, picked, move.value);
          moves.push_back(move);
        end
      end
      info($sformatf(
           "eqd_assured: round %0d, %0d moves written for frame %0d", round, moves.size(), frame));
    end
    wait_ticks(1);
  end

  // Let the last maps commit, then read the events the host has not read yet
  wait_ticks(env.tables.map_lead + 10);
  host_drain_once();
  last_frame = model.last_built_frame() - env.tables.map_lead - 2;

  // Compare each move's effective frame and map with the model
  held = 0;
  slices_after = 0;
  pending = 0;
  lost = 0;
  foreach (moves[i]) begin
    move = moves[i];
    if (!move.taken) begin
      pending++;
      check(0, $sformatf(
            "eqd_assured: channel %0d ONU %0d move written for frame %0d never taken",
            move.channel,
            move.onu,
            move.written_for
            ));
      continue;
    end
    if (move.held) held++;
    if (move.lost) lost++;
    if (move.served && move.slice_after) slices_after++;
    if (eqd_assured_committed(
            move.channel,
            move.onu,
            move.value,
            move.written_for,
            last_frame + env.tables.map_lead,
            committed_frame,
            committed_effective
        )) begin
      check(committed_frame == move.effective && committed_effective == move.effective, $sformatf(
            "eqd_assured: channel %0d ONU %0d update in map %0d effective %0d, model %0d",
            move.channel,
            move.onu,
            committed_frame,
            committed_effective,
            move.effective
            ));
    end else begin
      check(
          0, $sformatf(
          "eqd_assured: channel %0d ONU %0d update not in any committed map", move.channel, move.onu
          ));
    end
  end
  info($sformatf(
       "eqd_assured: %0d moves, %0d held by the model, %0d lose a service, %0d in service frames with a slice 2k frames on, %0d untaken",
       moves.size(),
       held,
       lost,
       slices_after,
       pending
       ));
  check(crowded_moves == MAX_EQD_PER_FRAME * NUM_CHANNELS, $sformatf(
        "eqd_assured: %0d moves in service frames written for one frame", crowded_moves));
  check(held > 0, $sformatf("eqd_assured: %0d moves held by assured holds", held));
  check(slices_after > 0, $sformatf(
        "eqd_assured: %0d moves in service frames with a slice 2k frames on", slices_after));
  check(moves.size() >= EQD_ASSURED_ROUNDS * NUM_CHANNELS, $sformatf(
        "eqd_assured: %0d moves written", moves.size()));
  check_event_order("eqd_assured", {EVT_EQD_UPDATE, EVT_FIXED_DROPPED}, 0, host_from, model_from);

  env.measure.check_assured(first_frame, last_frame);
  expect_outcomes(EQD_ASSURED_ROUNDS * NUM_CHANNELS);
  expect_strobes();
  check(env.windows_seen > 0, $sformatf("%0d quiet windows checked", env.windows_seen));
endtask
