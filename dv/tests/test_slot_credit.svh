// Credit of a fronthaul slot that changes queue

localparam int unsigned CREDIT_ONUS = 8;
localparam int unsigned CREDIT_QUEUES_PER_ONU = 8;
localparam int unsigned CREDIT_SPARE_ONU = 8;
localparam int unsigned CREDIT_FIRST_OFFSET = 500;
localparam int unsigned CREDIT_SPACING = 700;
localparam int unsigned CREDIT_LENGTH = 40;
localparam int unsigned CREDIT_REQUEST_BYTES = 200;
localparam int unsigned CREDIT_SETTLE_TICKS = 8;

// Queue of each fronthaul entry of channel 0, the ONU of each queue and the margin written
int unsigned credit_owner[FH_QUEUES];
int unsigned credit_onu[NUM_QUEUES];
int unsigned credit_spare;
int unsigned credit_margin;

// Nine ONUs on channel 0 alone. The eight queues of each of ONUs 0 to 7 hold one fronthaul entry
// each, so they take all 64 slots, and one queue of ONU 8 holds none. The low rates of the 64
// queues keep their buckets below the burst size for the whole run.
task automatic credit_population();
  int unsigned queue;
  setup_profiles();
  credit_margin = env.tables.drift_margin_written + 1;
  reg_write(REG_FRONTHAUL_MARGIN, 32'(credit_margin));
  for (int onu = 0; onu <= CREDIT_SPARE_ONU; onu++) begin
    add_random_onu(onu, $urandom_range(NUM_PROFILES - 1, 0), 2'b01);
  end
  for (int e = 0; e < FH_QUEUES; e++) begin
    queue = e;
    credit_onu[queue] = e / CREDIT_QUEUES_PER_ONU;
    add_queue(queue, credit_onu[queue], TIER_FRONTHAUL, POLICY_CH0, 1, 0, 4000, 0, $urandom_range(
              250, 100), 0);
    env.coop.add_queue(queue);
    credit_owner[e] = queue;
    add_periodic(0, e, PERIODIC_FRONTHAUL, queue, credit_onu[queue],
                 CREDIT_FIRST_OFFSET + e * CREDIT_SPACING, CREDIT_LENGTH);
  end
  credit_spare = FH_QUEUES + $urandom_range(CREDIT_QUEUES_PER_ONU - 1, 0);
  credit_onu[credit_spare] = CREDIT_SPARE_ONU;
  add_queue(credit_spare, CREDIT_SPARE_ONU, TIER_FRONTHAUL, POLICY_CH0, 1, 0, 4000, 0,
            $urandom_range(500, 100), 0);
  env.coop.add_queue(credit_spare);
  info($sformatf(
       "slot_credit: queues 0 to 63 of ONUs 0 to 7 in the 64 slots, queue %0d of ONU %0d without",
       credit_spare,
       CREDIT_SPARE_ONU
       ));
endtask

function automatic int unsigned credit_offset(int unsigned entry);
  return CREDIT_FIRST_OFFSET + entry * CREDIT_SPACING;
endfunction

// True when no EqD update waits and no ONU of the population is held at admission
function automatic bit credit_settled();
  if (!model.eqd_settled()) return 0;
  for (int onu = 0; onu <= CREDIT_SPARE_ONU; onu++) if (model.eqd_hold[0][onu]) return 0;
  return 1;
endfunction

function automatic void credit_owners(output int unsigned owners[$]);
  owners = {};
  foreach (credit_owner[e]) owners.push_back(credit_owner[e]);
endfunction

// Compare every slot of the fronthaul queue table, valid bit, queue, mirror and outstanding count
task automatic credit_check_table(string label);
  int unsigned owners[$];
  credit_owners(owners);
  check_fronthaul_table(label, owners);
endtask

// Read words 1 and 2 of the slot that holds a queue
task automatic credit_read_slot(int unsigned queue, output bit [31:0] mirror,
                                output bit [31:0] outstanding);
  bit [31:0] data;
  bit [15:0] address;
  address = '0;
  mirror = '1;
  outstanding = '1;
  for (int s = 0; s < FH_QUEUES; s++) begin
    reg_read(16'(TABLE_FRONTHAUL + s * 16), data);
    if (data[31] && data[9:0] == queue) address = 16'(TABLE_FRONTHAUL + s * 16);
  end
  check(address != '0, $sformatf("slot_credit: queue %0d holds a fronthaul slot", queue));
  if (address == '0) return;
  reg_read(16'(address + 4), mirror);
  reg_read(16'(address + 8), outstanding);
endtask

// Wait through the next tick until its build has sent its map, early in the frame
task automatic credit_fresh_tick();
  wait_ticks(1);
  u_du.wait_safe();
endtask

// Stop building and give a fronthaul entry, with its offset and length, to another queue. The
// commit swaps at the next tick, which finds building off. Wait a few thousand cycles after it,
// because the cooperative path rebuilds its slots after the swap.
task automatic credit_move(string label, int unsigned entry, int unsigned queue);
  int unsigned swaps_before;
  set_enable(0);
  swaps_before = model.commit_swaps;
  info($sformatf(
       "%s: entry %0d at word %0d goes from queue %0d to queue %0d",
       label,
       entry,
       credit_offset(
           entry
       ),
       credit_owner[entry],
       queue
       ));
  add_periodic(0, entry, PERIODIC_FRONTHAUL, queue, credit_onu[queue], credit_offset(entry),
               CREDIT_LENGTH);
  credit_owner[entry] = queue;
  commit();
  check(model.commit_swaps == swaps_before + 1, $sformatf(
        "%s: the commit swapped at the tick of frame %0d, which found building off",
        label,
        current_frame
        ));
  wait_core(REPLAY_DRAIN_CYCLES);
endtask

// Send one request of a queue whose deadline is the end of the occurrence of an entry in a frame
task automatic credit_request(int unsigned queue, int unsigned entry, int unsigned bytes,
                              longint unsigned frame, output verdict_rec_t verdict);
  bit [31:0] seconds;
  bit [NS_W-1:0] nanoseconds;
  longint unsigned latency;
  u_du.deadline_after(coop_ns_until(frame, credit_offset(entry) + CREDIT_LENGTH + credit_margin),
                      seconds, nanoseconds);
  u_du.post(16'(coop_tag), queue_t'(queue), bytes, seconds, nanoseconds);
  coop_tag++;
  u_du.wait_verdict(verdict, latency);
endtask

// Book one request of an entry's queue into a frame, with a deadline only that occurrence meets
task automatic credit_book(string label, int unsigned entry, longint unsigned frame);
  verdict_rec_t verdict;
  credit_request(credit_owner[entry], entry, 8 * $urandom_range(30, 10), frame, verdict);
  check(verdict.admit && verdict.frame == rframe_t'(frame), $sformatf(
        "%s: request of queue %0d booked into frame %0d, verdict reason %s frame %0d",
        label,
        credit_owner[entry],
        frame,
        verdict.reason.name(),
        verdict.frame
        ));
endtask

// Wait through the ticks up to the build of a frame
task automatic credit_seal(string label, longint unsigned frame);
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

// Take a queue's bookings of some frames off the bench's open bookings, because the swap drops
// them, and give how many there were
function automatic int unsigned credit_forget(int unsigned queue, longint unsigned first,
                                              longint unsigned last);
  int unsigned count;
  longint unsigned frame;
  longint unsigned keys[$];
  coop_booking_t kept[$];
  count = 0;
  foreach (env.coop.booked[key]) keys.push_back(key);
  foreach (keys[i]) begin
    frame = (keys[i] >> 16) & 64'hFF_FFFF_FFFF;
    if (frame < first || frame > last) continue;
    kept = {};
    foreach (env.coop.booked[keys[i]][r]) begin
      if (env.coop.booked[keys[i]][r].queue == queue) count++;
      else kept.push_back(env.coop.booked[keys[i]][r]);
    end
    if (kept.size() == 0) env.coop.booked.delete(keys[i]);
    else env.coop.booked[keys[i]] = kept;
  end
  return count;
endfunction

// Mark where the events of a phase start, once the builds so far have raised theirs
task automatic credit_mark(int unsigned queues[$], output int unsigned host_from,
                           output int unsigned model_from, output int unsigned counted[$],
                           output int unsigned modelled[$]);
  int unsigned misses;
  wait_core(REPLAY_DRAIN_CYCLES);
  host_drain_once();
  host_from = host_events.size();
  model_from = model.events.size();
  counted = {};
  modelled = {};
  foreach (queues[i]) begin
    coop_read_misses(queues[i], misses);
    counted.push_back(misses);
    modelled.push_back(model.queue_deadline_misses(queues[i]));
  end
endtask

// Check the deadline misses of some queues since a mark against a count the case gives, through
// the model, and the counters and events the host read against the model
task automatic credit_check_misses(string label, int unsigned queues[$], int unsigned misses[$],
                                   int unsigned host_from, int unsigned model_from,
                                   int unsigned counted_before[$], int unsigned modelled_before[$]);
  int unsigned counted;
  int unsigned modelled;
  int unsigned raised;
  int unsigned read;
  wait_core(REPLAY_DRAIN_CYCLES);
  host_drain_once();
  foreach (queues[i]) begin
    coop_read_misses(queues[i], counted);
    modelled = model.queue_deadline_misses(queues[i]);
    check(modelled - modelled_before[i] == misses[i], $sformatf(
          "%s: the model counts %0d deadline misses of queue %0d, the case %0d",
          label,
          modelled - modelled_before[i],
          queues[i],
          misses[i]
          ));
    check(counted - counted_before[i] == modelled - modelled_before[i], $sformatf(
          "%s: queue %0d deadline misses rose by %0d, model %0d",
          label,
          queues[i],
          counted - counted_before[i],
          modelled - modelled_before[i]
          ));
    raised = lastbeat_events(0, model_from, EVT_DEADLINE_MISS, queues[i]);
    read   = lastbeat_events(1, host_from, EVT_DEADLINE_MISS, queues[i]);
    check(read == raised, $sformatf(
          "%s: host read %0d EVT_DEADLINE_MISS of queue %0d, model %0d",
          label,
          read,
          queues[i],
          raised
          ));
  end
endtask

// Build for a few frames from a stop, and let the EqD updates of the start settle
task automatic credit_run(int unsigned lead, int unsigned frames);
  reg_write(REG_MAP_LEAD, 32'(lead));
  wait_ticks(1);
  set_enable(1);
  info($sformatf("slot_credit: building enabled for %0d frames", frames));
  wait_ticks(frames);
  for (int t = 0; t < CREDIT_SETTLE_TICKS && !credit_settled(); t++) wait_ticks(1);
  check(credit_settled(), "slot_credit: no EqD update waits and no ONU is held");
endtask

// The commit gives A's entry to B, which then asks for 25 words in the occurrence two frames
// after the seal pointer. B's mirror is its general credit after its last final sweep, so the
// request is admitted and word 1 of B's slot reads that credit.
task automatic credit_phase_moved(int unsigned entry);
  string label;
  verdict_rec_t verdict;
  bit [31:0] mirror;
  bit [31:0] outstanding;
  longint unsigned frame;
  int unsigned a;
  int unsigned b;
  int unsigned host_from;
  int unsigned model_from;
  int unsigned counted[$];
  int unsigned modelled[$];

  a = credit_owner[entry];
  b = credit_spare;
  label = $sformatf("slot_credit moved: A %0d, B %0d", a, b);
  credit_mark({a, b}, host_from, model_from, counted, modelled);
  credit_fresh_tick();
  credit_move(label, entry, b);
  credit_check_table($sformatf("%s, after the swap", label));

  // Ask for B's words before the tick that resumes building
  frame = longint'(model.last_built_frame()) + 2;
  credit_read_slot(b, mirror, outstanding);
  info($sformatf(
       "%s: B's slot reads mirror %0d and outstanding %0d, model %0d and %0d",
       label,
       mirror,
       outstanding,
       model.credit_mirror(
           b
       ),
       model.outstanding_words(
           b
       )
       ));
  check(mirror == model.credit_mirror(b), $sformatf(
        "%s: word 1 of B's slot reads %0d, B's general credit after its last final sweep %0d",
        label,
        mirror,
        model.credit_mirror(
            b
        )
        ));
  u_du.wait_safe();
  credit_request(b, entry, CREDIT_REQUEST_BYTES, frame, verdict);
  check(verdict.admit && verdict.reason == REASON_ADMITTED && verdict.frame == rframe_t'(frame),
        $sformatf(
        "%s: B's request of 25 words due at the end of frame %0d's occurrence is admitted there, verdict reason %s (%0d) frame %0d, model mirror %0d",
        label,
        frame,
        verdict.reason.name(),
        verdict.reason,
        verdict.frame,
        model.credit_mirror(
            b
        )
        ));
  set_enable(1);
  credit_seal(label, frame);
  u_du.wait_safe();
  credit_check_table($sformatf("%s, after the build of frame %0d", label, frame));
  coop_drain();
  credit_check_misses(label, {a, b}, {0, 0}, host_from, model_from, counted, modelled);
endtask

// A's last booked frame is the last one built before the stop, so its words are sealed and still
// owed when the commit gives A's entry to B. The next final sweep debits them from A's bucket
// alone. B's mirror and outstanding count stay B's own. A commit then gives the entry back to A,
// whose mirror is A's general credit after that debit, which the rate check of A's requests
// shows.
task automatic credit_phase_owed(int unsigned entry);
  string label;
  verdict_rec_t verdict;
  longint unsigned first;
  longint unsigned frame;
  longint room;
  int unsigned frames;
  int unsigned a;
  int unsigned b;
  int unsigned host_from;
  int unsigned model_from;
  int unsigned counted[$];
  int unsigned modelled[$];

  a = credit_owner[entry];
  b = credit_spare;
  frames = $urandom_range(3, 2);
  label = $sformatf("slot_credit owed: A %0d, B %0d", a, b);
  credit_mark({a, b}, host_from, model_from, counted, modelled);

  // Book A's frames and stop right after the build of the last
  u_du.wait_safe();
  first = longint'(model.last_built_frame()) + 1;
  for (longint unsigned f = first; f < first + frames; f++) credit_book(label, entry, f);
  u_du.wait_all_verdicts();
  credit_seal(label, first + frames - 1);
  info($sformatf(
       "%s: A's frames %0d to %0d sealed, %0d words of frame %0d owed",
       label,
       first,
       first + frames - 1,
       model.fh_sealed[a],
       first + frames - 1
       ));
  check(model.fh_sealed[a] > 0, $sformatf(
        "%s: the model holds A's sealed words for the next final sweep", label));
  credit_move(label, entry, b);
  credit_check_table($sformatf("%s, after the swap", label));

  // Let one build debit A's owed words
  set_enable(1);
  credit_fresh_tick();
  check(model.fh_sealed[a] == 0 && model.swept_words(a) > 0, $sformatf(
        "%s: the final sweep at the tick of frame %0d debited %0d words of A",
        label,
        current_frame,
        model.swept_words(
            a
        )
        ));
  credit_check_table($sformatf("%s, after the first build after the swap", label));

  // Give the entry back to A and probe the rate check at A's room
  credit_fresh_tick();
  credit_move($sformatf("%s, back to A", label), entry, a);
  credit_check_table($sformatf("%s, after the swap back to A", label));
  frame = longint'(model.last_built_frame()) + 2;
  room  = model.rate_room(a);
  info($sformatf("%s: A's mirror %0d, rate room %0d words", label, model.credit_mirror(a), room));
  u_du.wait_safe();
  credit_request(a, entry, 8 * int'(room + 1), frame, verdict);
  check(!verdict.admit && verdict.reason == REASON_RATE_EXCEEDED, $sformatf(
        "%s: A's request of %0d words, one above its room, refused as RATE_EXCEEDED, verdict reason %s",
        label,
        room + 1,
        verdict.reason.name()
        ));
  credit_request(a, entry, 8 * int'(room), frame, verdict);
  check(!verdict.admit && verdict.reason == REASON_NO_ROOM, $sformatf(
        "%s: A's request of %0d words, its whole room, passes the rate check and finds no room, verdict reason %s",
        label,
        room,
        verdict.reason.name()
        ));
  set_enable(1);
  credit_fresh_tick();
  credit_check_table($sformatf("%s, after the build after the swap back", label));
  credit_check_misses(label, {a, b}, {0, 0}, host_from, model_from, counted, modelled);
endtask

// Give a fronthaul entry to another queue through a commit accepted while building runs, then
// stop building, so that the commit swaps at the next tick before its frame E. The frames between
// the seal pointer and E were open for booking against the old tables.
task automatic credit_move_accepted(string label, int unsigned entry, int unsigned queue);
  int unsigned swaps_before;
  swaps_before = model.commit_swaps;
  info($sformatf(
       "%s: entry %0d at word %0d goes from queue %0d to queue %0d",
       label,
       entry,
       credit_offset(
           entry
       ),
       credit_owner[entry],
       queue
       ));
  add_periodic(0, entry, PERIODIC_FRONTHAUL, queue, credit_onu[queue], credit_offset(entry),
               CREDIT_LENGTH);
  credit_owner[entry] = queue;
  commit();
  set_enable(0);
  wait_ticks(1);
  check(model.commit_swaps == swaps_before + 1, $sformatf(
        "%s: the accepted commit for frame %0d swapped at the tick of frame %0d, which found building off",
        label,
        model.commit_frame(),
        current_frame
        ));
  wait_core(REPLAY_DRAIN_CYCLES);
endtask

// Book B's request into a frame after the swap, while building is stopped
task automatic credit_book_spare(string label, int unsigned entry, longint unsigned frame);
  verdict_rec_t verdict;
  u_du.wait_safe();
  credit_request(credit_spare, entry, CREDIT_REQUEST_BYTES, frame, verdict);
  check(verdict.admit && verdict.frame == rframe_t'(frame), $sformatf(
        "%s: B's request of 25 words booked into frame %0d, verdict reason %s frame %0d, model mirror %0d",
        label,
        frame,
        verdict.reason.name(),
        verdict.frame,
        model.credit_mirror(
            credit_spare
        )
        ));
endtask

// A books the two frames after the one that the first build after the swap skips. The commit
// is accepted at the build of the frame after the seal pointer, and the next tick finds building
// off and swaps, which drops A's bookings as misses of A. B books a later frame. The builds after
// the swap seal nothing of A's into B's occurrences, debit nothing of A's from B and leave B's
// outstanding count at B's words.
task automatic credit_phase_unsealed(int unsigned entry);
  string label;
  longint unsigned seal;
  longint unsigned first;
  longint unsigned last;
  longint unsigned frame;
  int unsigned a;
  int unsigned b;
  int unsigned dropped;
  int unsigned host_from;
  int unsigned model_from;
  int unsigned counted[$];
  int unsigned modelled[$];

  a = credit_owner[entry];
  b = credit_spare;
  label = $sformatf("slot_credit unsealed: A %0d, B %0d", a, b);
  credit_mark({a, b}, host_from, model_from, counted, modelled);
  credit_fresh_tick();
  seal  = longint'(model.last_built_frame());
  first = seal + 3;
  last  = seal + 4;
  for (longint unsigned f = first; f <= last; f++) credit_book(label, entry, f);
  u_du.wait_all_verdicts();
  label = $sformatf("%s, A's frames %0d to %0d", label, first, last);
  credit_move_accepted(label, entry, b);
  dropped = credit_forget(a, first, last);
  check(dropped == 2, $sformatf("%s: the swap drops A's %0d bookings, 2 booked", label, dropped));
  credit_check_table($sformatf("%s, after the swap", label));
  frame = last + 2;
  credit_book_spare(label, entry, frame);

  // Build A's frames, checking the table after each build
  set_enable(1);
  while (longint'(model.last_built_frame()) < last + 1) begin
    credit_fresh_tick();
    credit_check_table($sformatf("%s, after the build of frame %0d", label, model.last_built_frame()
                       ));
  end
  credit_seal(label, frame);
  u_du.wait_safe();
  credit_check_table($sformatf("%s, after the build of frame %0d", label, frame));
  coop_drain();
  credit_check_misses(label, {a, b}, {2, 0}, host_from, model_from, counted, modelled);
endtask

// A books the frame that the first build after the swap skips, through the same accepted commit
// and stop. B then books the frame after that build's. The sweep of that build drops A's lane,
// whose words left A's outstanding count at the swap, while B's outstanding count keeps B's words.
task automatic credit_phase_lane(int unsigned entry);
  string label;
  bit [31:0] mirror;
  bit [31:0] outstanding;
  longint unsigned skipped;
  longint unsigned frame;
  int unsigned a;
  int unsigned b;
  int unsigned dropped;
  int unsigned host_from;
  int unsigned model_from;
  int unsigned counted[$];
  int unsigned modelled[$];

  a = credit_owner[entry];
  b = credit_spare;
  label = $sformatf("slot_credit lane: A %0d, B %0d", a, b);
  credit_mark({a, b}, host_from, model_from, counted, modelled);
  credit_fresh_tick();
  skipped = longint'(model.last_built_frame()) + 2;
  credit_book(label, entry, skipped);
  u_du.wait_all_verdicts();
  label = $sformatf("%s, A's frame %0d", label, skipped);
  credit_move_accepted(label, entry, b);
  dropped = credit_forget(a, skipped, skipped);
  check(dropped == 1, $sformatf("%s: the swap drops A's %0d bookings, 1 booked", label, dropped));
  credit_check_table($sformatf("%s, after the swap", label));

  // Book B after the first build, then let that build skip A's frame
  frame = skipped + 2;
  credit_book_spare(label, entry, frame);
  set_enable(1);
  credit_fresh_tick();
  check(model.last_built_frame() == skipped + 1, $sformatf(
        "%s: the first build after the swap made frame %0d, model %0d",
        label,
        skipped + 1,
        model.last_built_frame()
        ));
  credit_read_slot(b, mirror, outstanding);
  check(outstanding == model.outstanding_words(b), $sformatf(
        "%s: B's outstanding count reads %0d after the sweep that dropped A's frame %0d, model %0d",
        label,
        outstanding,
        skipped,
        model.outstanding_words(
            b
        )
        ));
  credit_check_table($sformatf("%s, after the build that skipped frame %0d", label, skipped));
  credit_seal(label, frame);
  u_du.wait_safe();
  credit_check_table($sformatf("%s, after the build of frame %0d", label, frame));
  coop_drain();
  credit_check_misses(label, {a, b}, {1, 0}, host_from, model_from, counted, modelled);
endtask

// All 64 fronthaul slots are in use on channel 0, and queue B of ONU 8 holds none. Building runs
// for a few frames, then a commit that swaps at a tick without a build gives the entry of a queue
// A, with its offset and length, to B. The default run asks for B's words right after the swap.
// With +credit_owed, +credit_unsealed or +credit_lane, A's bookings sealed before the swap, booked
// in frames built after it, or in the frame the first build skips follow A. The lead, the queues,
// the rates and the booked words are drawn from the seed.
task automatic test_slot_credit();
  int unsigned lead;
  int unsigned entry;
  longint unsigned through;
  lead  = $urandom_range(8, 2);
  entry = $urandom_range(FH_QUEUES - 1, 0);
  credit_population();
  reg_write(REG_MAP_LEAD, 32'(lead));
  commit();
  start_host_drain();
  coop_load_time();
  credit_run(lead, $urandom_range(5, 3));
  info($sformatf("slot_credit: lead %0d, building since frame %0d", lead, current_frame));
  if ($test$plusargs("credit_owed")) credit_phase_owed(entry);
  else if ($test$plusargs("credit_unsealed")) credit_phase_unsealed(entry);
  else if ($test$plusargs("credit_lane")) credit_phase_lane(entry);
  else credit_phase_moved(entry);

  // Let the bursts of the frames built so far arrive, so that their strobes are checked
  through = longint'(model.last_built_frame()) + 1;
  while (longint'(current_frame) <= through) wait_ticks(1);
  expect_outcomes(3 * NUM_CHANNELS);
  expect_strobes();
endtask
