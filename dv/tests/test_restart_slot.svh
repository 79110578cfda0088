// Misses of sealed bookings whose fronthaul slot changed queue

localparam int unsigned SLOT_FRONTHAUL_ONUS = 8;
localparam int unsigned SLOT_SPARE_ONUS = 4;
localparam int unsigned SLOT_QUEUES_PER_ONU = 8;
localparam int unsigned SLOT_FIRST_OFFSET = 200;
localparam int unsigned SLOT_SPACING = 750;
localparam int unsigned SLOT_BOOKED_FRAMES = 4;
localparam int unsigned SLOT_RESTART_WORD = 20_000;
localparam int unsigned SLOT_LOST_STALL = 80_000;
localparam int unsigned SLOT_SETTLE_TICKS = 8;

// Queue, offset and length of each fronthaul entry of channel 0, and the ONU of each queue
int unsigned slot_owner[FH_QUEUES];
int unsigned slot_offset[FH_QUEUES];
int unsigned slot_length[FH_QUEUES];
int unsigned slot_onu[NUM_QUEUES];
int unsigned slot_queues[$];

// Twelve ONUs with eight fronthaul queues each. The queues of the first eight ONUs hold one
// fronthaul entry each on channel 0, so they take all 64 slots, and the last four ONUs hold none.
// Even ONUs are on channel 0 alone in the dual build.
task automatic slot_population();
  int unsigned first_onu;
  int unsigned first_queue;
  int unsigned onu;
  int unsigned queue;
  setup_profiles();
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  first_onu = $urandom_range(NUM_ONUS / 2 - SLOT_FRONTHAUL_ONUS - SLOT_SPARE_ONUS, 0);
  first_queue = SLOT_QUEUES_PER_ONU *
      $urandom_range(NUM_QUEUES / SLOT_QUEUES_PER_ONU - SLOT_FRONTHAUL_ONUS - SLOT_SPARE_ONUS, 0);
  for (int k = 0; k < SLOT_FRONTHAUL_ONUS + SLOT_SPARE_ONUS; k++) begin
    onu = 2 * (first_onu + k);
    add_random_onu(onu, $urandom_range(NUM_PROFILES - 1, 0), channels_of(onu));
    for (int i = 0; i < SLOT_QUEUES_PER_ONU; i++) begin
      queue = first_queue + k * SLOT_QUEUES_PER_ONU + i;
      coop_add_queue(queue, onu, 4000, 32_000);
      slot_onu[queue] = onu;
      slot_queues.push_back(queue);
    end
  end
  for (int e = 0; e < FH_QUEUES; e++) begin
    slot_owner[e]  = slot_queues[e];
    slot_offset[e] = SLOT_FIRST_OFFSET + e * SLOT_SPACING + $urandom_range(50, 0);
    slot_length[e] = $urandom_range(400, 100);
    add_periodic(0, e, PERIODIC_FRONTHAUL, slot_owner[e], slot_onu[slot_owner[e]], slot_offset[e],
                 slot_length[e]);
  end
  info($sformatf(
       "restart_slot: queues %0d to %0d of ONUs %0d to %0d, queues %0d to %0d in the 64 slots",
       first_queue,
       first_queue + slot_queues.size() - 1,
       2 * first_onu,
       onu,
       first_queue,
       first_queue + FH_QUEUES - 1
       ));
endtask

// True when no EqD update waits and no ONU of the population is held at admission
function automatic bit slot_settled();
  if (!model.eqd_settled()) return 0;
  foreach (slot_queues[i]) if (model.eqd_hold[0][slot_onu[slot_queues[i]]]) return 0;
  return 1;
endfunction

// Pick a queue of an ONU that holds no fronthaul entry
function automatic int unsigned slot_spare_queue();
  bit holding[int unsigned];
  int unsigned spare[$];
  for (int e = 0; e < FH_QUEUES; e++) holding[slot_onu[slot_owner[e]]] = 1;
  foreach (slot_queues[i]) begin
    if (!holding.exists(slot_onu[slot_queues[i]])) spare.push_back(slot_queues[i]);
  end
  return spare[$urandom_range(spare.size()-1, 0)];
endfunction

// Enable building at a lead from a stop, and let the build of the first tick seal its map
task automatic slot_start(int unsigned lead);
  reg_write(REG_MAP_LEAD, 32'(lead));
  wait_ticks(1);
  set_enable(1);
  wait_ticks(1);
  for (int t = 0; t < SLOT_SETTLE_TICKS && !slot_settled(); t++) wait_ticks(1);
  check(slot_settled(), "restart_slot: no EqD update waits and no ONU is held before the bookings");
endtask

// Mark where the events of a round start, once the builds so far have raised theirs
task automatic slot_mark(output int unsigned host_from, output int unsigned model_from);
  wait_core(REPLAY_DRAIN_CYCLES);
  host_drain_once();
  host_from  = host_events.size();
  model_from = model.events.size();
endtask

// Read the deadline misses of some queues and the model's counts
task automatic slot_read_misses(int unsigned queues[$], output int unsigned counted[$],
                                output int unsigned modelled[$]);
  int unsigned misses;
  counted  = {};
  modelled = {};
  foreach (queues[i]) begin
    coop_read_misses(queues[i], misses);
    counted.push_back(misses);
    modelled.push_back(model.queue_deadline_misses(queues[i]));
  end
endtask

// Give a fronthaul entry to another queue, with the same offset and length, while building is
// off, so that the commit swaps at the next tick. Then compare the fronthaul queue table. Wait a
// few thousand cycles first, because the cooperative path rebuilds its slots after the swap.
task automatic slot_move(string label, int unsigned entry, int unsigned queue);
  int unsigned owners[$];
  int unsigned swaps_before;
  set_enable(0);
  swaps_before = model.commit_swaps;
  info($sformatf(
       "%s: entry %0d at word %0d goes from queue %0d to queue %0d",
       label,
       entry,
       slot_offset[entry],
       slot_owner[entry],
       queue
       ));
  add_periodic(0, entry, PERIODIC_FRONTHAUL, queue, slot_onu[queue], slot_offset[entry],
               slot_length[entry]);
  slot_owner[entry] = queue;
  commit();
  check(model.commit_swaps == swaps_before + 1, $sformatf(
        "%s: the commit swapped at the tick of frame %0d, which found building off",
        label,
        current_frame
        ));
  foreach (slot_owner[e]) owners.push_back(slot_owner[e]);
  wait_core(REPLAY_DRAIN_CYCLES);

  check_fronthaul_table($sformatf("%s, after the swap", label), owners);
endtask

// Drop the word reset pin at a word of the current frame for some word cycles, then let the
// replays and the first tick of the new timeline pass
task automatic slot_restart(string label, int unsigned reset_words);
  longint unsigned drop_cycle;
  drop_cycle = frame_start_cycle + longint'(SLOT_RESTART_WORD) * FRAME_CORE_CYCLES / FRAME_WORDS;
  check(core_cycle < drop_cycle, $sformatf(
        "%s: word reset due at word %0d of frame %0d not passed yet",
        label,
        SLOT_RESTART_WORD,
        current_frame
        ));
  restart_at(drop_cycle, 0, reset_words);
  u_host.tick_guard = 1;
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  host_drain_once();
endtask

// Compare every event the host read from a mark on with the model's, counted per type and
// identifier, because the design may raise the events of one restart over several cycles
task automatic slot_check_events(string label, int unsigned host_from, int unsigned model_from);
  int unsigned seen[bit [23:0]];
  int unsigned expected[bit [23:0]];
  bit [23:0] key;
  event_type_e kind;
  for (int i = host_from; i < host_events.size(); i++) begin
    key = {host_events[i].kind, host_events[i].id};
    if (!seen.exists(key)) seen[key] = 0;
    if (!expected.exists(key)) expected[key] = 0;
    seen[key]++;
  end
  for (int i = model_from; i < model.events.size(); i++) begin
    key = {8'(model.events[i].kind), 16'(model.events[i].id)};
    if (!seen.exists(key)) seen[key] = 0;
    if (!expected.exists(key)) expected[key] = 0;
    expected[key]++;
  end
  foreach (seen[k]) begin
    kind = event_type_e'(k[23:16]);
    check(seen[k] == expected[k], $sformatf(
          "%s: host read %0d %s of identifier %0d, model %0d",
          label,
          seen[k],
          kind.name(),
          k[15:0],
          expected[k]
          ));
  end
  info($sformatf(
       "%s: %0d events read, %0d modelled",
       label,
       host_events.size() - host_from,
       model.events.size() - model_from
       ));
endtask

// Check the deadline misses and lost bookings of each queue of a round against the specification
// through the model, then the counters and events the host read against the model
task automatic slot_check_round(string label, int unsigned queues[$], int unsigned misses[$],
                                int unsigned lost[$], int unsigned counted_before[$],
                                int unsigned modelled_before[$], int unsigned host_from,
                                int unsigned model_from);
  int unsigned counted [$];
  int unsigned modelled[$];
  int unsigned raised;
  slot_read_misses(queues, counted, modelled);
  foreach (queues[i]) begin
    check(modelled[i] - modelled_before[i] == misses[i], $sformatf(
          "%s: the model counts %0d deadline misses of queue %0d, the specification %0d",
          label,
          modelled[i] - modelled_before[i],
          queues[i],
          misses[i]
          ));
    raised = lastbeat_events(0, model_from, EVT_DEADLINE_MISS, queues[i]);
    check(raised == misses[i], $sformatf(
          "%s: the model raises %0d EVT_DEADLINE_MISS of queue %0d, the specification %0d",
          label,
          raised,
          queues[i],
          misses[i]
          ));
    raised = lastbeat_events(0, model_from, EVT_BOOKING_LOST, queues[i]);
    check(raised == lost[i], $sformatf(
          "%s: the model raises %0d EVT_BOOKING_LOST of queue %0d, the specification %0d",
          label,
          raised,
          queues[i],
          lost[i]
          ));
    check(counted[i] - counted_before[i] == modelled[i] - modelled_before[i], $sformatf(
          "%s: queue %0d deadline misses rose by %0d, model %0d",
          label,
          queues[i],
          counted[i] - counted_before[i],
          modelled[i] - modelled_before[i]
          ));
    info($sformatf(
         "%s: queue %0d counts %0d deadline misses, EVT_DEADLINE_MISS %0d, EVT_BOOKING_LOST %0d",
         label,
         queues[i],
         counted[i] - counted_before[i],
         lastbeat_events(
             1, host_from, EVT_DEADLINE_MISS, queues[i]
         ),
         lastbeat_events(
             1, host_from, EVT_BOOKING_LOST, queues[i]
         )
         ));
  end
  slot_check_events(label, host_from, model_from);
endtask

// Book one request of the entry's queue into each of some frames after the seal pointer, the
// first of them skip frames later, and return the first
task automatic slot_book(int unsigned entry, int unsigned skip, int unsigned frames,
                         output longint unsigned first);
  u_du.wait_safe();
  first = longint'(model.last_built_frame()) + 1 + skip;
  for (longint unsigned f = first; f < first + frames; f++) begin
    deadline_book(f, slot_owner[entry], slot_offset[entry]);
  end
  u_du.wait_all_verdicts();
endtask

// Wait through the tick that builds a frame, so that its map is sealed
task automatic slot_seal(string label, longint unsigned frame);
  for (int t = 0; t < BOOKING_HORIZON && longint'(model.last_built_frame()) < frame; t++) begin
    wait_ticks(1);
  end
  check(model.last_built_frame() == frame, $sformatf(
        "%s: frame %0d built at the tick of frame %0d, model built %0d",
        label,
        frame,
        current_frame,
        model.last_built_frame()
        ));
endtask

// A books four frames, a commit at a tick without a build gives A's entry to B, and a word
// reset follows in that tick's frame, before A's frames. Each of A's sealed occurrences is a
// deadline miss of A, and B has none.
task automatic slot_round_moved(int unsigned lead);
  int unsigned entry;
  int unsigned a;
  int unsigned b;
  int unsigned reset_words;
  longint unsigned first;
  int unsigned counted[$];
  int unsigned modelled[$];
  int unsigned host_from;
  int unsigned model_from;
  string label;

  entry = $urandom_range(FH_QUEUES - 1, 0);
  a = slot_owner[entry];
  b = slot_spare_queue();
  reset_words = $urandom_range(33, 3);
  slot_start(lead);
  slot_mark(host_from, model_from);
  slot_read_misses({a, b}, counted, modelled);
  slot_book(entry, $urandom_range(1, 0), SLOT_BOOKED_FRAMES, first);
  label = $sformatf(
      "restart_slot moved: lead %0d, A %0d, B %0d, frames %0d to %0d, reset %0d words",
      lead,
      a,
      b,
      first,
      first + SLOT_BOOKED_FRAMES - 1,
      reset_words
  );
  info(label);
  slot_seal(label, first + SLOT_BOOKED_FRAMES - 1);
  slot_move(label, entry, b);
  slot_restart(label, reset_words);
  slot_check_round(label, {a, b}, {SLOT_BOOKED_FRAMES, 0}, {0, 0}, counted, modelled, host_from,
                   model_from);
  coop_load_time();
endtask

// A books lead - 4 frames and a commit gives A's entry to B. Building then resumes, and after
// its first build, whose final sweep gives B's slot its credit mirror, B books the frame that the
// next build makes. After that build a second commit gives the entry to C, and a word reset
// follows before A's frames.
task automatic slot_round_twice(int unsigned lead);
  int unsigned entry;
  int unsigned a;
  int unsigned b;
  int unsigned c;
  int unsigned frames;
  int unsigned reset_words;
  longint unsigned first;
  longint unsigned b_frame;
  int unsigned counted[$];
  int unsigned modelled[$];
  int unsigned host_from;
  int unsigned model_from;
  string label;

  entry = $urandom_range(FH_QUEUES - 1, 0);
  a = slot_owner[entry];
  b = slot_spare_queue();
  frames = lead - 4;
  reset_words = $urandom_range(33, 3);
  slot_start(lead);
  slot_mark(host_from, model_from);
  slot_book(entry, $urandom_range(1, 0), frames, first);
  b_frame = first + frames + 2;
  label = $sformatf(
      "restart_slot twice: lead %0d, A %0d, B %0d, A's frames %0d to %0d, B's frame %0d, reset %0d words",
      lead,
      a,
      b,
      first,
      first + frames - 1,
      b_frame,
      reset_words
  );
  info(label);
  slot_seal(label, first + frames - 1);
  slot_move(label, entry, b);

  // Resume building, which skips the frame after A's last, and book B after the first build
  set_enable(1);
  slot_seal(label, b_frame - 1);
  u_du.wait_safe();
  deadline_book(b_frame, b, slot_offset[entry]);
  u_du.wait_all_verdicts();
  slot_seal(label, b_frame);

  c = slot_spare_queue();
  label = $sformatf("%s, C %0d", label, c);
  slot_read_misses({a, b, c}, counted, modelled);
  slot_move(label, entry, c);
  slot_restart(label, reset_words);
  slot_check_round(label, {a, b, c}, {frames, 1, 0}, {0, 0, 0}, counted, modelled, host_from,
                   model_from);
  coop_load_time();
endtask

// Stall the normal map of a frame on channel 0, into a lost map or into a fallback committed a
// drawn number of cycles before the next frame start
task automatic slot_stall(longint unsigned frame, bit lost);
  env.sinks[0].ready_mode = READY_STALL;
  env.sinks[0].stall_frame = frame;
  env.sinks[0].stall_cycles = lost ? SLOT_LOST_STALL : 0;
  env.sinks[0].stall_before_start = lost ? 0 : $urandom_range(1000, 50);
  env.sinks[0].stall_armed = 1;
endtask

// Wait until the framer stalls the map it was armed for
task automatic slot_wait_stall(string label, longint unsigned frame);
  for (int i = 0; i < FRAME_CORE_CYCLES && env.sinks[0].stall_armed; i++) @(negedge clk_core);
  check(!env.sinks[0].stall_armed, $sformatf(
        "%s: the framer stalled the map of frame %0d", label, frame));
endtask

// A books four frames. The framer stalls the map of the third into a fallback and the map of the
// fourth into a lost map, whose outcome comes at the tick at which a commit gives A's entry to B.
// Each of the two records raises one EVT_DEADLINE_MISS and one EVT_BOOKING_LOST of A and counts
// one deadline miss of A. A's first two frames are delivered.
task automatic slot_round_stall(int unsigned lead);
  int unsigned entry;
  int unsigned a;
  int unsigned b;
  longint unsigned first;
  longint unsigned fallback_frame;
  longint unsigned lost_frame;
  int unsigned counted[$];
  int unsigned modelled[$];
  int unsigned host_from;
  int unsigned model_from;
  string label;

  entry = $urandom_range(FH_QUEUES - 1, 0);
  a = slot_owner[entry];
  b = slot_spare_queue();
  slot_start(lead);
  slot_mark(host_from, model_from);
  slot_read_misses({a, b}, counted, modelled);
  slot_book(entry, $urandom_range(1, 0), SLOT_BOOKED_FRAMES, first);
  fallback_frame = first + SLOT_BOOKED_FRAMES - 2;
  lost_frame = first + SLOT_BOOKED_FRAMES - 1;
  label = $sformatf(
      "restart_slot stall: lead %0d, A %0d, B %0d, frames %0d to %0d, fallback %0d, lost %0d",
      lead,
      a,
      b,
      first,
      lost_frame,
      fallback_frame,
      lost_frame
  );
  info(label);

  // Arm the second stall once the framer holds the first map
  slot_stall(fallback_frame, 0);
  slot_seal(label, fallback_frame);
  slot_wait_stall(label, fallback_frame);
  slot_stall(lost_frame, 1);
  slot_seal(label, lost_frame);
  slot_wait_stall(label, lost_frame);
  env.sinks[0].ready_mode = READY_ALWAYS;
  slot_move(label, entry, b);

  // Let A's delivered frames pass
  while (current_frame <= first + 1) wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  host_drain_once();
  check(env.sinks[0].state(fallback_frame).outcome == COMMIT_FALLBACK, $sformatf(
        "%s: frame %0d committed as a fallback", label, fallback_frame));
  check(env.sinks[0].state(lost_frame).outcome == COMMIT_LOST, $sformatf(
        "%s: frame %0d lost", label, lost_frame));
  slot_check_round(label, {a, b}, {2, 0}, {2, 0}, counted, modelled, host_from, model_from);
endtask

// All 64 fronthaul slots in use on channel 0. In each round a queue A books frames that are
// sealed before a commit at a tick without a build gives A's entry, with the same offset and
// length, to a queue B of an ONU without a fronthaul entry, so that B takes the slot A leaves.
// The first round restarts the timeline before A's frames, the second moves the entry on to a
// third queue C after B booked and sealed one frame, and the third stalls two of A's maps into
// a fallback and a lost map instead of a restart. The sealed bookings stay with the queue that
// made them. The leads, queues, booked frames and reset lengths are drawn from the seed.
task automatic test_restart_slot();
  int unsigned leads[3];
  foreach (leads[i]) leads[i] = $urandom_range(8, 6);
  slot_population();
  reg_write(REG_MAP_LEAD, 32'(leads[0]));
  start_building();
  start_host_drain();
  coop_load_time();
  for (int t = 0; t < SLOT_SETTLE_TICKS && !slot_settled(); t++) wait_ticks(1);
  check(slot_settled(), "restart_slot: the start-up EqD updates settled");
  set_enable(0);
  wait_ticks(1);

  slot_round_moved(leads[0]);
  slot_round_twice(leads[1]);
  slot_round_stall(leads[2]);

  check(env.coop.admitted == 2 * SLOT_BOOKED_FRAMES + leads[1] - 3, $sformatf(
        "restart_slot: %0d requests admitted, %0d booked",
        env.coop.admitted,
        2 * SLOT_BOOKED_FRAMES + leads[1] - 3
        ));
  coop_expect_targets(2 * SLOT_BOOKED_FRAMES + leads[1] - 3);
  expect_outcomes(3 * NUM_CHANNELS, 1, 1);
  expect_strobes();
endtask
