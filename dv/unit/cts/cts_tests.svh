// Cooperative path tests

periodic_entry_t plan_a[2][$];
periodic_entry_t plan_b[2][$];
periodic_entry_t plan_c[2][$];

task automatic build_plans();
  plan_a[0] = {
    entry(PERIODIC_FRONTHAUL, 24, 12, 20, 500, 0, 0),
    entry(PERIODIC_FIXED, 300, 3, 500, 400, 0, 0),
    entry(PERIODIC_FRONTHAUL, 10, 1, 2000, 1200, 0, 0),
    entry(PERIODIC_FRONTHAUL, 11, 2, 6000, 800, 1, 1),
    entry(PERIODIC_FRONTHAUL, 10, 1, 12000, 600, 1, 0),
    entry(PERIODIC_FRONTHAUL, 12, 4, 20000, 3000, 2, 2),
    entry(PERIODIC_FIXED, 301, 7, 24000, 300, 0, 0),
    entry(PERIODIC_FRONTHAUL, 13, 5, 30000, 1000, 0, 0),
    entry(PERIODIC_FRONTHAUL, 20, 9, 40000, 1000, 0, 0),
    entry(PERIODIC_FRONTHAUL, 21, 10, 45000, 1500, 0, 0),
    entry(PERIODIC_FRONTHAUL, 22, 11, 46800, 1500, 1, 1),
    entry(PERIODIC_FRONTHAUL, 23, 13, 48300, 900, 0, 0)
  };
  plan_a[1] = {
    entry(PERIODIC_FRONTHAUL, 10, 1, 2000, 1000, 0, 0),
    entry(PERIODIC_FRONTHAUL, 11, 2, 9000, 500, 0, 0),
    entry(PERIODIC_FRONTHAUL, 14, 6, 25000, 2000, 0, 0)
  };

  // Queue 15 arrives first, queue 11 leaves channel 0, one region of queue 10 shrinks
  plan_b[0] = {
    entry(PERIODIC_FRONTHAUL, 24, 12, 20, 500, 0, 0),
    entry(PERIODIC_FIXED, 300, 3, 500, 400, 0, 0),
    entry(PERIODIC_FRONTHAUL, 15, 8, 1000, 500, 0, 0),
    entry(PERIODIC_FRONTHAUL, 10, 1, 2000, 1200, 0, 0),
    entry(PERIODIC_FRONTHAUL, 10, 1, 12000, 500, 1, 0),
    entry(PERIODIC_FRONTHAUL, 12, 4, 20000, 3000, 2, 6),
    entry(PERIODIC_FIXED, 301, 7, 24000, 300, 0, 0),
    entry(PERIODIC_FRONTHAUL, 13, 5, 30000, 1000, 0, 0),
    entry(PERIODIC_FRONTHAUL, 20, 9, 40000, 1000, 0, 0),
    entry(PERIODIC_FRONTHAUL, 21, 10, 45000, 1500, 0, 0),
    entry(PERIODIC_FRONTHAUL, 22, 11, 46800, 1500, 1, 0),
    entry(PERIODIC_FRONTHAUL, 23, 13, 48300, 900, 0, 0)
  };
  plan_b[1] = plan_a[1];

  // Queue 20 moves 1,000 words later and queue 16 takes its entry index
  plan_c[0] = plan_b[0];
  plan_c[0].delete(8);
  plan_c[0].insert(8, entry(PERIODIC_FRONTHAUL, 20, 9, 41000, 1000, 0, 0));
  plan_c[0].insert(8, entry(PERIODIC_FRONTHAUL, 16, 14, 35000, 800, 0, 0));
  plan_c[1] = plan_b[1];
  fh_queues = {10, 11, 12, 13, 14, 15, 20, 21, 22, 23, 24};
endtask

function automatic cts_model::region_t region_of(int c, int queue);
  foreach (table_regions[c][i]) begin
    if (table_regions[c][i].entry.queue == queue) return table_regions[c][i];
  end
  return '{default: 0};
endfunction

// Deadline a given time after the snapshot
function automatic cts_model::request_t after(int queue, longint bytes, longint delay_ns);
  longint target = snapshot_ns + delay_ns;
  return make_request(
      queue, bytes, (target / 1_000_000_000) & 64'hFFFF_FFFF, target % 1_000_000_000
  );
endfunction

function automatic cts_model::request_t far(int queue, longint bytes);
  return after(queue, bytes, 64'd1_000_000_000);
endfunction

function automatic cts_model::request_t by_word(int queue, longint bytes, longint frame,
                                                longint word);
  longint target = time_of(frame, word + model.margin);
  return make_request(
      queue, bytes, (target / 1_000_000_000) & 64'hFFFF_FFFF, target % 1_000_000_000
  );
endfunction

task automatic test_reset();
  int closed = 0;
  $display("[%0d ch] test reset: the request port stays closed while the store clears",
           NUM_CHANNELS);
  rst_n = 1'b0;
  cycles(5);
  @(negedge clk);
  rst_n = 1'b1;
  while (!coop_ready && (closed < 1000)) begin
    @(negedge clk);
    closed++;
  end
  check((closed > 2 * FH_QUEUES) && coop_ready, $sformatf(
        "port closed for %0d cycles after reset", closed));
  $display("[%0d ch]   port closed for %0d cycles", NUM_CHANNELS, closed);
  check_table();
endtask

task automatic test_setup();
  $display("[%0d ch] test setup: commit, mirrors and no booking before the first seal",
           NUM_CHANNELS);
  set_rx_frame(1000);
  publish_snapshot(1000, 0, 1'b1, step_count);
  commit_tables(plan_a);
  final_sweep();
  send(far(10, 800));
  settle();
  check(last_verdict.reason == REASON_DEADLINE_PAST, "booking before the first seal");
  next_frame();
  next_frame();
  check_table();
  table_write_and_range();
endtask

// Slot of a queue, found through word 0 of the fronthaul table
task automatic find_slot(int queue, output int slot);
  logic [31:0] data;
  slot = -1;
  for (int s = 0; s < FH_QUEUES; s++) begin
    table_read(s, 0, data);
    if (data == (32'h8000_0000 | 32'(queue))) slot = s;
  end
endtask

// Word 0 of a fronthaul queue entry gives the valid bit in [31] and the queue in [9:0]
task automatic test_table_word();
  int slots[int];
  logic [31:0] data;
  $display("[%0d ch] test table word: valid bit and queue of every slot", NUM_CHANNELS);
  for (int s = 0; s < FH_QUEUES; s++) begin
    table_read(s, 0, data);
    check((data[30:QUEUE_W] == '0) && (!data[31] || !slots.exists(int'(data[QUEUE_W-1:0]))),
          $sformatf("slot %0d word 0 reads %08h", s, data));
    if (data[31]) slots[int'(data[QUEUE_W-1:0])] = s;
  end
  foreach (model.allocated[q]) begin
    if (model.allocated[q]) begin
      check(slots.exists(q), $sformatf("no slot reads %08h for queue %0d", 32'h8000_0000 | 32'(q), q
            ));
    end
  end
  $display("[%0d ch]   %0d slots read back valid", NUM_CHANNELS, slots.size());
endtask

task automatic test_reasons();
  cts_model::request_t r;

  $display("[%0d ch] test reasons: every reason of the check order", NUM_CHANNELS);
  send(far(10, 800));
  settle();
  check(last_verdict.admit, "plain request admitted");

  // Malformed framing and fields
  send(far(10, 800), 1);
  send(far(11, 800), 2);
  r = far(10, 800);
  r.reserved0 = 5;
  send(r);
  r = far(10, 800);
  r.reserved1 = 1;
  send(r);
  r = far(10, 800);
  r.nanoseconds = 1_000_000_007;
  send(r);
  send(far(10, 0));
  settle();
  check(last_verdict.reason == REASON_MALFORMED, "zero bytes malformed");

  // Queue without a fronthaul entry
  send(far(999, 800));
  settle();
  check(last_verdict.reason == REASON_UNKNOWN_QUEUE, "unknown queue");

  // Invalid and stepped time
  publish_snapshot(frame_now, 0, 1'b0, step_count);
  send(far(10, 800));
  settle();
  check(last_verdict.reason == REASON_TIME_INVALID, "invalid snapshot");
  publish_snapshot(frame_now, 0, 1'b1, step_count);
  @(negedge clk);
  step_pending = 1'b1;
  r = far(10, 800);
  r.stepped = 1;
  send(r);
  settle();
  step_pending = 1'b0;
  check(last_verdict.reason == REASON_TIME_STEPPED, "step pending");

  // Deadlines
  send(after(10, 800, -64'd1_000_000));
  settle();
  check(last_verdict.reason == REASON_DEADLINE_PAST, "deadline before the snapshot");
  send(after(10, 800, 64'd3_000_000_000));
  settle();
  check(last_verdict.reason == REASON_BEYOND_HORIZON, "deadline beyond the horizon");
  send(after(10, 800, 64'd2_147_483_000));
  send(after(10, 800, 64'd20_000));
  settle();
  check(last_verdict.reason == REASON_DEADLINE_PAST, "deadline before every occurrence");

  // Credit
  mirror_credit[12] = 50;
  final_sweep();
  send(far(12, 800));
  settle();
  check(last_verdict.reason == REASON_RATE_EXCEEDED, "rate exceeded");
  mirror_credit[12] = 30000;
  final_sweep();

  // Room and quiet windows
  send(far(13, 8008));
  settle();
  check(last_verdict.reason == REASON_NO_ROOM, "no room");
  for (int f = 1; f <= 16; f++) open_window(0, frame_now + f, 29800, 400, 7);
  wait_open();
  send(far(13, 800));
  settle();
  check(last_verdict.reason == REASON_BLOCKED, "blocked by the quiet window");
  send(far(12, 64'hFFFF_FFFF));
  settle();
endtask

// R5: every occurrence but the earliest is full
task automatic test_earliest();
  int latency_before;
  $display("[%0d ch] test earliest: only the first of twelve occurrences has room", NUM_CHANNELS);
  for (int i = 0; i < 11; i++) send(far(20, 8000), 0, 1, 0, i > 0);
  settle();
  latency_before = latency_max;
  latency_max = 0;
  send(far(20, 8000));
  settle();
  check(last_verdict.admit && (int'(last_verdict.frame) == int'(16'(model.seal[0] + 1))), $sformatf(
        "earliest occurrence booked in frame %0d", last_verdict.frame));
  $display("[%0d ch]   earliest occurrence admitted in frame %0d after %0d cycles", NUM_CHANNELS,
           last_verdict.frame, latency_max);
  if (latency_before > latency_max) latency_max = latency_before;
  send(far(20, 8));
  settle();
  check(last_verdict.reason == REASON_NO_ROOM, "all occurrences full");
endtask

task automatic random_request(int shape_weight, bit back_to_back);
  int queues[$] = {10, 11, 12, 14, 15, 20, 21, 22, 23, 24, 999};
  cts_model::request_t r;
  longint delay_ns;
  longint bytes;

  // Deadlines inside the booking horizon, across the whole range, past and beyond
  case ($urandom_range(
      0, 9
  ))
    0, 1, 2, 3, 4: delay_ns = longint'($urandom_range(0, 2_400_000));
    5, 6, 7: delay_ns = longint'($urandom_range(0, 2_147_483_000));
    8:
    delay_ns = longint'($urandom_range(2_147_483_000, 2_147_484_000)) +
        64'd1_000_000_000 * longint'($urandom_range(0, 1));
    default: delay_ns = -longint'($urandom_range(0, 2_000_000));
  endcase
  bytes = longint'($urandom_range(1, 12000));
  if ($urandom_range(0, 19) == 0) bytes = longint'($urandom());
  r = after(queues[$urandom_range(0, queues.size()-1)], bytes, delay_ns);
  if ($urandom_range(0, 99) < shape_weight) r.reserved0 = 1;
  send(r, 0, 1, 0, back_to_back);
endtask

task automatic test_back_to_back();
  longint first;
  $display("[%0d ch] test back-to-back: 32 requests with no idle cycle", NUM_CHANNELS);
  stalled_beats = 0;
  first = cycle;
  for (int i = 0; i < 32; i++) random_request(5, i > 0);
  $display("[%0d ch]   32 requests taken in %0d cycles, %0d stalled", NUM_CHANNELS, cycle - first,
           stalled_beats);
  check(stalled_beats == 0, "full request rate sustained");
  settle();
  $display("[%0d ch]   %0d verdicts so far, latency at most %0d cycles", NUM_CHANNELS,
           verdicts_seen, latency_max);
endtask

// R3: bookings far ahead are held against the mirror until debited
task automatic test_rate();
  int admitted = 0;
  int rejected = 0;
  $display("[%0d ch] test rate: book far ahead until the credit runs out", NUM_CHANNELS);
  final_sweep();
  mirror_credit[21] = model.value(model.outstanding, 21) + 5000;
  final_sweep();
  for (int i = 0; i < 8; i++) begin
    send(far(21, 8000));
    settle();
    if (last_verdict.admit) admitted++;
    if (last_verdict.reason == REASON_RATE_EXCEEDED) rejected++;
  end
  check((admitted == 5) && (rejected == 3), $sformatf(
        "admitted %0d and refused %0d against a mirror of 5000", admitted, rejected));
  check_table();
  for (int i = 0; i < 13; i++) next_frame();
  send(far(21, 8000));
  settle();
  check(last_verdict.admit, "admitted again once the sealed words are debited");
  mirror_credit[21] = 30000;
  final_sweep();
endtask

// A request decided while the final sweep debits sealed words is judged
// against a mirror and an outstanding count that belong together
task automatic test_rate_sweep();
  cts_model::region_t region;
  longint target;
  int slot;
  int refused;
  logic [31:0] credit;
  logic [31:0] words;

  $display("[%0d ch] test rate sweep: requests decided while the final sweep debits", NUM_CHANNELS);
  region = region_of(0, 21);
  find_slot(21, slot);
  check(slot >= 0, "queue 21 has a slot");

  // Leave room for 200 words and book them into the next frame to seal
  final_sweep();
  mirror_credit[21] = model.value(model.outstanding, 21) + 200;
  final_sweep();
  target = model.seal[0] + 1;
  expect_verdict(by_word(21, 1600, target, 45300 + longint'(model.words_of(region, target))), 1,
                 REASON_ADMITTED, target, "200 words in the next frame to seal");
  expect_verdict(far(21, 8), 0, REASON_RATE_EXCEEDED, 0, "no word left");

  // Seal them and return the credit after their debit, so no word is free at any time
  next_frame();
  check(model.value(model.sealed, 21) == 200, "200 sealed words wait for their debit");
  mirror_credit[21] = model.value(model.mirror, 21) - 200;
  refused = count_of(reasons, int'(REASON_RATE_EXCEEDED));
  fork
    final_sweep(60);
    for (int i = 0; i < 24; i++) send(far(21, 8), 0, 1, 0, i > 0);
    begin
      cycles(16);
      table_read(slot, 1, credit);
      table_read(slot, 2, words);
      check((int'(credit) == model.value(model.mirror, 21)) && (int'(words) == model.value(
            model.outstanding, 21)), $sformatf(
            "mirror %0d and outstanding %0d between the debit and the credit, want %0d and %0d",
            credit,
            words,
            model.value(
                model.mirror, 21
            ),
            model.value(
                model.outstanding, 21
            )
            ));
    end
  join
  settle();
  refused = count_of(reasons, int'(REASON_RATE_EXCEEDED)) - refused;
  $display("[%0d ch]   %0d of 24 requests refused across the sweep", NUM_CHANNELS, refused);
  check(refused == 24, "every request across the sweep refused for its rate");
  check_table();
  mirror_credit[21] = 30000;
  final_sweep();
endtask

// R9: a step while the request is converted
task automatic test_step();
  cts_model::request_t r;
  $display("[%0d ch] test step: a time step during a request", NUM_CHANNELS);
  r = far(10, 800);
  r.stepped = 1;
  send(r);
  step_count++;
  publish_snapshot(frame_now, 0, 1'b1, step_count);
  settle();
  check(last_verdict.reason == REASON_TIME_STEPPED, "step landed during conversion");
  send(far(10, 800));
  settle();
  check(last_verdict.admit, "admitted after the step has landed");
endtask

// Seal the only fitting frame at every cycle around the decision
task automatic test_seal_race();
  int admitted = 0;
  int refused = 0;
  cts_model::region_t region;
  $display("[%0d ch] test seal race: the chosen frame is sealed while the request decides",
           NUM_CHANNELS);
  region = region_of(0, 21);
  for (int delay = 18; delay <= 42; delay++) begin
    longint target;
    set_rx_frame(frame_now + 1);
    publish_snapshot(frame_now, 0, 1'b1, step_count);
    cycles(2);
    target = model.seal[0] + 1;
    race_seen = 0;
    send(by_word(21, 8, target, 45100), 0, 1, 1);
    cycles(delay - 1);
    @(negedge clk);
    seal_valid[0] = 1'b1;
    seal_frame[0] = frame_t'(target);
    @(negedge clk);
    seal_valid[0] = 1'b0;
    settle();
    check(race_seen, "race verdict seen");
    if (race_verdict.admit) begin
      admitted++;
      check(!race_verdict.channel && (int'(race_verdict.frame) == int'(16'(target))),
            "race booking in the sealed frame");
      model.book(region, target, 8);
    end else begin
      refused++;
      check(race_verdict.reason == REASON_DEADLINE_PAST, "race refused as past");
    end
    model.seal_frame(0, target);
    lookups(0, target);
    wait_open();
    cycles(250);
  end
  $display("[%0d ch]   %0d booked before the seal, %0d refused after it, %0d retried",
           NUM_CHANNELS, admitted, refused, retries);
  check((admitted > 0) && (refused > 0) && (retries > 0), "both sides of the race covered");
  for (int i = 0; i < 3; i++) next_frame();
  final_sweep();
endtask

task automatic test_commit();
  $display("[%0d ch] test commit: a commit removes and changes booked regions", NUM_CHANNELS);
  for (int i = 0; i < 6; i++) send(far(10, 400), 0, 1, 0, i > 0);
  for (int i = 0; i < 4; i++) send(far(11, 400), 0, 1, 0, i > 0);
  for (int i = 0; i < 3; i++) send(far(22, 400), 0, 1, 0, i > 0);
  send(far(12, 400));
  settle();
  commit_tables(plan_b);
  check_misses("commit");
  check_table();
  next_frame();
  next_frame();
  send(far(15, 400));
  settle();
  check(last_verdict.admit, "new queue admitted after its first mirror");
endtask

// Frame of a 16-bit verdict frame within the horizon of the receiver frame
function automatic longint full_frame(rframe_t frame);
  return frame_now + longint'(16'(frame - 16'(frame_now)));
endfunction

task automatic test_commit_frame();
  longint effective;
  longint frame;
  periodic_entry_t built[2][$];
  int refused = 0;
  int kept = 0;

  $display("[%0d ch] test commit frame: no booking at or after E until the swap", NUM_CHANNELS);
  next_frame();
  effective = frame_now + 17;
  accept_commit(effective);
  $display("[%0d ch]   commit accepted for frame %0d at receiver frame %0d", NUM_CHANNELS,
           effective, frame_now);

  // Fill queue 13 in every frame it can book
  for (int i = 0; i < 12; i++) send(far(13, 8000), 0, 1, 0, i > 0);
  settle();

  // Bring E into the horizon, where queue 13 has its only room
  while (model.seal[0] < effective - 1) begin
    next_frame();
    send(far(13, 8000));
    settle();

    // Give the reason of a request that sees no frame at or after E. With
    // the seal at E - 1 no occurrence is left at all.
    check(
        !last_verdict.admit && (last_verdict.reason == ((model.seal[0] + 1 < effective) ?
          REASON_NO_ROOM : REASON_DEADLINE_PAST)),
        $sformatf(
        "queue 13 in frame %0d: room only at or after E gives reason %0d",
        frame_now,
        last_verdict.reason
        ));
    refused++;
    send(far(20, 800));
    settle();
    frame = full_frame(last_verdict.frame);
    check(!last_verdict.admit || (frame < effective), $sformatf(
          "queue 20 booked in frame %0d against E %0d", frame, effective));
    kept += int'(last_verdict.admit);
  end
  check((frame_now + 16 >= effective) && (kept > 0), "E inside the horizon before the swap");
  $display("[%0d ch]   %0d requests refused while E was in the horizon, %0d booked before E",
           NUM_CHANNELS, refused, kept);

  // Swap at the tick that builds E, moving the booked region of queue 20
  built = tables;
  commit_tables(plan_c);
  fh_queues.push_back(16);
  check_misses("commit at E");
  check(model.lookup(0, 8, effective - 1) > 0, "queue 20 holds words in E - 1");
  lookups_in(0, effective - 1, built[0]);
  @(negedge clk);
  booking_lost_valid[0] = 1'b1;
  booking_lost[0] = '{entry: entry_index_t'(8), frame: frame_t'(effective - 1)};
  model.booking_lost(0, 8, effective - 1);
  @(negedge clk);
  booking_lost_valid[0] = 1'b0;
  check_misses("lost before E");
  final_sweep();
  check_table();

  // Book at and after E against the new regions
  next_frame();
  send(far(13, 8000));
  settle();
  frame = full_frame(last_verdict.frame);
  check(last_verdict.admit && (frame >= effective), $sformatf(
        "queue 13 booked in frame %0d after the swap", frame));
  send(far(20, 800));
  settle();
  check(last_verdict.admit && (last_verdict.start_word >= 41000), $sformatf(
        "queue 20 booked at word %0d of its moved region", last_verdict.start_word));
  while (model.seal[0] < effective + 1) next_frame();
  check_misses("after E");
endtask

// A request decides around the acceptance, or around the swap
task automatic test_commit_races();
  int early = 0;
  int late = 0;
  int retried = retries;
  cts_model::region_t region;

  $display("[%0d ch] test commit races: requests decide around the acceptance and the swap",
           NUM_CHANNELS);
  region = region_of(0, 21);
  for (int pass = 0; pass < 2; pass++) begin
    for (int delay = 20; delay <= 36; delay += 2) begin
      longint effective;
      longint closed_at;
      longint frame;

      // Put E inside the horizon so that the race decides between E and E - 1
      effective = frame_now + 16;
      if (pass == 1) accept_commit(effective);
      race_seen = 0;
      send(far(21, 8), 0, 1, 1);
      cycles(delay - 1);
      if (pass == 0) begin
        accept_commit(effective);
        closed_at = cycle;
        settle();
      end else begin
        closed_at = cycle;
        fork
          commit_tables(tables);
          settle();
        join
      end
      check(race_seen, "race verdict seen");
      frame = full_frame(race_verdict.frame);
      if (race_verdict.admit) begin
        check((frame < effective) || ((pass == 0) && (race_inserted < closed_at)), $sformatf(
              "race booking in frame %0d, E %0d, written at %0d, closed at %0d",
              frame,
              effective,
              race_inserted,
              closed_at
              ));
        if (frame < effective) late++;
        else early++;
        model.book(region, frame, 8);
      end
      if (pass == 0) commit_tables(tables);
      check_misses("commit race");
    end
  end
  $display("[%0d ch]   %0d booked at E before acceptance, %0d kept before E, %0d retried",
           NUM_CHANNELS, early, late, retries - retried);
  check((early > 0) && (late > 0) && (retries > retried), "both sides of the race covered");
  next_frame();
endtask

task automatic test_lost();
  $display("[%0d ch] test lost: bookings dropped by a lost map", NUM_CHANNELS);
  for (int i = 0; i < 3; i++) begin
    @(negedge clk);
    booking_lost_valid[0] = 1'b1;
    booking_lost[0] = '{entry: entry_index_t'(i), frame: frame_t'(frame_now + 2)};
    model.booking_lost(0, i, frame_now + 2);
  end
  @(negedge clk);
  booking_lost_valid[0] = 1'b0;
  check_misses("lost");
endtask

task automatic test_gap();
  longint skipped;
  $display("[%0d ch] test gap: a frame is never sealed", NUM_CHANNELS);
  skipped = model.seal[0] + 1;
  send(by_word(21, 80, skipped, 45200));
  send(by_word(21, 80, skipped, 45300));
  settle();
  check(last_verdict.admit && (int'(last_verdict.frame) == int'(16'(skipped))),
        "booked in the frame that will be skipped");
  seal(0, skipped + 1);
  wait_open();
  check_misses("gap");
  next_frame();
endtask

// R5 under load: a burst of requests while a seal sweep and its lookups share the store
task automatic test_burst_at_seal();
  int latency_before;
  $display("[%0d ch] test burst at seal: 24 requests while a seal sweep runs", NUM_CHANNELS);
  latency_before = latency_max;
  latency_max = 0;
  set_rx_frame(frame_now + 1);
  publish_snapshot(frame_now, 0, 1'b1, step_count);
  final_sweep();
  fork
    seal(0, model.seal[0] + 1);
    begin
      cycles(2);
      for (int i = 0; i < 24; i++) send(far(fh_queues[i%fh_queues.size()], 80), 0, 1, 0, i > 0);
    end
  join
  settle();
  $display("[%0d ch]   verdict latency at most %0d cycles during the sweep", NUM_CHANNELS,
           latency_max);
  if (latency_before > latency_max) latency_max = latency_before;
  wait_open();
endtask

// Expect one verdict for a request sent on its own
task automatic expect_verdict(cts_model::request_t r, bit admit, verdict_reason_e reason,
                              longint frame, string what);
  send(r);
  settle();
  check(
      (last_verdict.admit == admit) && (last_verdict.reason == reason) &&
        (!admit || (int'(last_verdict.frame) == int'(16'(frame)))),
      $sformatf(
      "%s: got admit %0d reason %0d frame %0d",
      what,
      last_verdict.admit,
      last_verdict.reason,
      last_verdict.frame
      ));
endtask

// Footprints against slices of their own frame and of both neighbours
task automatic test_slices();
  longint first;
  longint clear;
  $display("[%0d ch] test slices: footprints against multi-frame and neighbouring slices",
           NUM_CHANNELS);
  next_frame();
  first = model.seal[0] + 1;
  check(first + 11 == frame_now + 16, "twelve frames between the seal and the horizon");

  // Slices of the frames in reach, in rising order
  open_window(0, first, 100, 100);
  open_window(0, first + 1, 48000, 500, 3);
  open_window(0, first + 4, 47000, 50600);
  open_window(0, first + 8, 0, 500, 4);
  open_window(0, first + 9, 48590, 200, 5);
  open_window(0, first + 10, 47000, 1400, 6);
  wait_open();
  $display("[%0d ch]   windows open in frames %0d to %0d", NUM_CHANNELS, first, first + 10);

  // Only the first frame fits, and its occurrence sits under a slice
  expect_verdict(by_word(24, 8, first, 1000), 0, REASON_BLOCKED, 0, "only a blocked occurrence");

  // The footprint starts in the previous frame and meets the slice at its end
  expect_verdict(by_word(24, 8, first + 2, 1000), 1, REASON_ADMITTED, first + 1,
                 "previous frame's slice");

  // A window runs through a whole frame into the next
  expect_verdict(by_word(13, 8, first + 5, 32000), 1, REASON_ADMITTED, first + 4,
                 "whole-frame tail slice");

  // The footprint crosses into a frame whose slice starts at word 0
  expect_verdict(by_word(23, 8, first + 8, 100), 1, REASON_ADMITTED, first + 6,
                 "next frame's slice at word 0");
  expect_verdict(by_word(24, 8, first + 10, 1000), 1, REASON_ADMITTED, first + 9, "tail slice");
  expect_verdict(by_word(23, 8, first + 10, 100), 1, REASON_ADMITTED, first + 8,
                 "own slice at the frame end");

  // The previous frame's slice ends just before the footprint starts
  expect_verdict(by_word(24, 8, first + 11, 1000), 1, REASON_ADMITTED, first + 11,
                 "previous frame's slice ends before the footprint");

  // Widen every footprint, which redoes every pass
  @(negedge clk);
  config_active.drift_margin = 3'd7;
  model.drift = 7;
  cycles(4);
  wait_open();
  $display("[%0d ch]   request port reopened %0d cycles after a drift margin change", NUM_CHANNELS,
           closed_cycles + 4);
  expect_verdict(by_word(24, 8, first + 11, 1000), 1, REASON_ADMITTED, first + 11,
                 "wider margin still clear of the previous frame");
  @(negedge clk);
  config_active.drift_margin = 3'd2;
  model.drift = 2;
  cycles(4);
  wait_open();

  // Plan beyond the horizon, so the slices reach it only as the receiver frame moves on
  clear = frame_now + 17;
  for (int f = 18; f <= 20; f++) open_window(0, frame_now + f, 29800, 400, 8);

  // Move the lanes on and check every occurrence against the model
  for (int i = 0; i < 4; i++) begin
    int queues[$] = {13, 23, 24};
    next_frame();
    expect_verdict(by_word(13, 8, frame_now + 16, 31100), 1, REASON_ADMITTED, clear,
                   "slices entered at the horizon");
    for (int j = 0; j < 12; j++) begin
      longint frame = frame_now + longint'($urandom_range(4, 17));
      send(by_word(
           queues[$urandom_range(
               0, 2
           )],
           longint'($urandom_range(
               8, 4000
           )),
           frame,
           longint'($urandom_range(
               0, 48599))
           ), 0, 1, 0, j > 0);
    end
    settle();
  end
endtask

// Send a burst and change the blocked bits while it is in flight
task automatic burst_across_change(bit by_plan, int delay);
  int refused = count_of(reasons, int'(REASON_BLOCKING_CHANGED));

  fork
    for (int i = 0; i < 10; i++) send(far(13, 800), 0, 1, 0, i > 0);
    begin
      cycles(delay);
      if (by_plan) begin
        open_window(0, longint'(rx_frame) + 17, 0, 100, 9);
      end else begin
        @(negedge clk);
        config_active.drift_margin = (config_active.drift_margin == 3'd2) ? 3'd3 : 3'd2;
      end
      cycles(3);
      model.drift = longint'(config_active.drift_margin);
    end
  join
  settle();
  wait_open();
  cycles(2);
  refused = count_of(reasons, int'(REASON_BLOCKING_CHANGED)) - refused;
  $display("[%0d ch]   %0d requests refused, port reopened %0d cycles after the change",
           NUM_CHANNELS, refused, reopen_cycle - change_cycle);
  check(refused > 0, "requests in flight refused at the change");
  check((reopen_cycle > change_cycle) && (reopen_cycle - change_cycle <= 2000),
        "port reopened within 2,000 cycles of the change");
  check(u_dut.u_blocks.urgent_q == 1'b0, "blocked bits follow the change when the port reopens");

  // Judge the next request against the new bits, as the model does
  send(far(13, 800));
  settle();
  check(last_verdict.reason != REASON_BLOCKING_CHANGED, "request after the change judged");
endtask

// Requests in flight when the margin changes or a plan lands within reach
task automatic test_in_flight();
  $display("[%0d ch] test in flight: requests across a change of the blocked bits", NUM_CHANNELS);
  next_frame();
  burst_across_change(0, 6);
  burst_across_change(0, 30);
  burst_across_change(1, 12);
  @(negedge clk);
  config_active.drift_margin = 3'd2;
  model.drift = 2;
  wait_open();
endtask

// Hold the ONUs of one queue's regions as a large EqD move does, then lift the hold
task automatic set_queue_hold(int queue, bit value);
  @(negedge clk);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    foreach (model.regions[c][i]) begin
      if (model.regions[c][i].entry.queue != queue) continue;
      eqd_hold[c][model.regions[c][i].entry.onu] = value;
      model.eqd_hold[c][model.regions[c][i].entry.onu] = value;
    end
  end
  cycles(4);
  wait_open();
endtask

task automatic test_eqd_hold();
  $display("[%0d ch] test EqD hold: occurrences of a held ONU are blocked", NUM_CHANNELS);
  next_frame();
  set_queue_hold(24, 1);
  $display("[%0d ch]   request port reopened %0d cycles after a hold", NUM_CHANNELS,
           closed_cycles + 4);
  expect_verdict(by_word(24, 8, frame_now + 10, 1000), 0, REASON_BLOCKED, 0, "held ONU");
  for (int j = 0; j < 8; j++) begin
    send(by_word(
         13,
         longint'($urandom_range(
             8, 400
         )),
         frame_now + longint'($urandom_range(
             4, 17
         )),
         longint'($urandom_range(
             0, 48599))
         ));
  end
  settle();
  set_queue_hold(24, 0);
  for (int j = 0; j < 8; j++) begin
    send(by_word(
         24,
         longint'($urandom_range(
             8, 400
         )),
         frame_now + longint'($urandom_range(
             4, 17
         )),
         longint'($urandom_range(
             0, 48599))
         ));
  end
  settle();
  check(!fh_idle, "bookings reported once words are outstanding");
endtask

task automatic test_backpressure();
  $display("[%0d ch] test back-pressure: the verdict port stalls", NUM_CHANNELS);
  stalled_beats = 0;
  backpressure = 1;
  random_miss_ready = 1;
  for (int i = 0; i < 40; i++) random_request(5, i > 0);
  settle();
  backpressure = 0;
  random_miss_ready = 0;
  check(stalled_beats > 0, "request port held back by the verdict buffer");
  $display("[%0d ch]   request beats stalled for %0d cycles", NUM_CHANNELS, stalled_beats);
endtask

task automatic test_random();
  $display("[%0d ch] test random: frames with windows, trims and mixed requests", NUM_CHANNELS);
  random_miss_ready = 1;
  for (int f = 0; f < 14; f++) begin
    trim = int'($urandom_range(0, 2_000_000)) - 1_000_000;
    if ($urandom_range(0, 3) == 0) trim = int'($urandom());
    config_active.fronthaul_margin = ($urandom_range(0, 2) == 0) ? word_t'($urandom()) : '0;
    model.margin = longint'(config_active.fronthaul_margin);
    if ($urandom_range(0, 3) == 0)
      mirror_credit[fh_queues[$urandom_range(
          0, fh_queues.size()-1
      )]] = int'($urandom_range(
          0, 20000
      ));
    next_frame();
    if ($urandom_range(0, 1) == 1) begin
      int c = $urandom_range(0, NUM_CHANNELS - 1);
      int length = ($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          6000, 120000
      ) : $urandom_range(
          1, 6000
      );
      open_window(c, frame_now + LEAD + 16, $urandom_range(0, 48599), length);
    end
    for (int i = 0; i < 10; i++) random_request(3, i > 0);
    settle();
  end
  random_miss_ready = 0;
  config_active.fronthaul_margin = '0;
  model.margin = 0;
  check_misses("random");
  check_table();
endtask

task automatic test_restart();
  cts_model::request_t r;
  $display("[%0d ch] test restart: the timeline restarts with bookings open", NUM_CHANNELS);
  send(far(10, 400));
  send(far(21, 400));
  send(far(12, 400));
  settle();
  r = far(10, 400);
  r.restarted = 1;
  send(r);
  @(negedge clk);
  timeline_restart = 1'b1;
  @(negedge clk);
  timeline_restart = 1'b0;
  model.restart();
  for (int c = 0; c < 2; c++) begin
    planned[c].delete();
    windows_end[c] = 0;
  end
  settle();
  check(last_verdict.reason == REASON_TIME_INVALID, "restart while the request converts");
  wait_open();
  check_misses("restart");
  send(far(10, 400));
  settle();
  check(last_verdict.reason == REASON_TIME_INVALID, "time invalid after the restart");
  set_rx_frame(0);
  publish_snapshot(0, 0, 1'b1, step_count);
  send(far(10, 400));
  settle();
  check(last_verdict.reason == REASON_DEADLINE_PAST, "no occurrence before the first seal");
  next_frame();
  next_frame();
  send(far(10, 400));
  settle();
  check(last_verdict.admit, "admitted on the new timeline");
  check_table();
endtask

// A restart counts every booked occurrence after the receiver frame once,
// those of sealed frames included
task automatic test_restart_sealed();
  cts_model::region_t region;
  longint first;
  longint last;
  longint sealed_frame;
  int index = -1;
  int slot;
  int events_before;
  int beats_before;
  int expected;

  $display("[%0d ch] test restart sealed: bookings sealed into built maps at a restart",
           NUM_CHANNELS);
  next_frame();
  region = region_of(0, 13);
  foreach (tables[0][i]) begin
    if ((tables[0][i].kind == PERIODIC_FRONTHAUL) && (int'(tables[0][i].queue) == 13)) index = i;
  end
  find_slot(13, slot);
  $display("[%0d ch]   queue 13 holds entry %0d and slot %0d", NUM_CHANNELS, index, slot);

  // Book one request into every frame from the seal pointer to the horizon
  first = model.seal[0] + 1;
  last  = frame_now + 16;
  for (longint f = first; f <= last; f++) begin
    expect_verdict(by_word(13, 80, f, 30100 + longint'(model.words_of(region, f))), 1,
                   REASON_ADMITTED, f, "booking before the restart");
  end

  // Seal five of them, the first of which the receiver frame reaches
  for (int i = 0; i < 4; i++) next_frame();
  set_rx_frame(frame_now + 1);
  publish_snapshot(frame_now, 0, 1'b1, step_count);
  final_sweep();
  for (int c = 1; c < NUM_CHANNELS; c++) seal(c, frame_now + LEAD);

  // Lose the booking of the last seal before its sweep reaches the row, and one sealed earlier
  while (u_dut.u_control.pending_q[0]) @(negedge clk);
  sealed_frame  = frame_now + LEAD;
  events_before = count_of(event_misses, 13);
  beats_before  = count_of(port_misses, 13);
  @(negedge clk);
  seal_valid[0] = 1'b1;
  seal_frame[0] = frame_t'(sealed_frame);
  @(negedge clk);
  seal_valid[0] = 1'b0;
  model.seal_frame(0, sealed_frame);
  booking_lost_valid[0] = 1'b1;
  booking_lost[0] = '{entry: entry_index_t'(index), frame: frame_t'(sealed_frame)};
  model.booking_lost(0, index, sealed_frame);
  @(negedge clk);
  booking_lost[0] = '{entry: entry_index_t'(index), frame: frame_t'(sealed_frame - 2)};
  model.booking_lost(0, index, sealed_frame - 2);
  @(negedge clk);
  booking_lost_valid[0] = 1'b0;
  lookups(0, sealed_frame);
  wait_open();
  cycles(100);

  // Restart in the receiver frame, which leaves every frame after it unreached
  expected = int'(last - frame_now);
  $display("[%0d ch]   restart in frame %0d with frames %0d to %0d sealed", NUM_CHANNELS,
           frame_now, first, sealed_frame);
  @(negedge clk);
  timeline_restart = 1'b1;
  @(negedge clk);
  timeline_restart = 1'b0;
  model.restart();
  for (int c = 0; c < 2; c++) begin
    planned[c].delete();
    windows_end[c] = 0;
  end
  wait_open();
  check_misses("restart with sealed bookings");
  $display("[%0d ch]   queue 13 counted %0d misses, %0d occurrences after the receiver frame",
           NUM_CHANNELS, count_of(event_misses, 13) - events_before, expected);
  check(count_of(event_misses, 13) - events_before == expected, $sformatf(
        "miss events of queue 13: got %0d want %0d",
        count_of(
            event_misses, 13
        ) - events_before,
        expected
        ));
  check(
      count_of(port_misses, 13) - beats_before == expected, $sformatf(
      "miss beats of queue 13: got %0d want %0d", count_of(port_misses, 13) - beats_before, expected
      ));

  // Start the new timeline
  set_rx_frame(0);
  publish_snapshot(0, 0, 1'b1, step_count);
  next_frame();
  next_frame();
  send(far(13, 400));
  settle();
  check(last_verdict.admit, "admitted on the new timeline");
endtask

// Lost bookings that fallback or lost maps report faster than the events can be raised
typedef struct {
  int index;
  longint frame;
  int queue;
} lost_report_t;

// Take every occurrence of a channel's fronthaul entries from a frame on, leaving out the
// queues of the other channel so that the events of each channel can be told apart
function automatic void lost_reports(int c, int count, longint from,
                                     output lost_report_t reports[$]);
  int others[int];
  reports.delete();
  for (int o = 0; o < NUM_CHANNELS; o++) begin
    if (o != c) foreach (model.regions[o][i]) others[int'(model.regions[o][i].entry.queue)] = 1;
  end
  for (longint f = from; reports.size() < count; f++) begin
    cts_model::region_t list[$];
    model.table_of(c, f, list);
    foreach (list[i]) begin
      int q = int'(list[i].entry.queue);
      if (!others.exists(q) && model.occurs(list[i].entry, f) && (reports.size() < count)) begin
        reports.push_back('{index: list[i].index, frame: f, queue: q});
      end
    end
  end
endfunction

// Offer the reports one a cycle, each held until the unit takes it
task automatic offer_lost(int c, lost_report_t reports[$]);
  foreach (reports[k]) begin
    int guard = 0;
    @(negedge clk);
    booking_lost_valid[c] = 1'b1;
    booking_lost[c] = '{
        entry: entry_index_t'(reports[k].index),
        frame: frame_t'(reports[k].frame)
    };
    while (!booking_lost_ready[c] && (guard < 5000)) begin
      @(negedge clk);
      guard++;
    end
    check(booking_lost_ready[c], $sformatf("channel %0d: lost booking %0d not taken", c, k));
    if (!booking_lost_ready[c]) break;
    model.booking_lost(c, reports[k].index, reports[k].frame);
  end
  @(negedge clk);
  booking_lost_valid[c] = 1'b0;
endtask

// Each report raises EVT_BOOKING_LOST and then EVT_DEADLINE_MISS of its queue, in the order
// each channel reported them
task automatic check_lost_events(int first, lost_report_t reports[2][$]);
  int next[2] = '{0, 0};
  int pairs = (event_log.size() - first) / 2;
  for (int k = 0; k < pairs; k++) begin
    event_t lost;
    event_t miss;
    int owner = -1;
    lost = event_log[first+2*k];
    miss = event_log[first+2*k+1];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ((next[c] < reports[c].size()) && (int'(lost.id) == reports[c][next[c]].queue) &&
          (lost.frame == rframe_t'(reports[c][next[c]].frame))) begin
        owner = c;
      end
    end
    check(
        (lost.event_type == EVT_BOOKING_LOST) && (miss.event_type == EVT_DEADLINE_MISS) &&
              (miss.id == lost.id) && (miss.frame == lost.frame) && (owner >= 0),
        $sformatf(
        "event pair %0d: %s of queue %0d frame %0d, then %s of queue %0d frame %0d",
        k,
        event_type_e'(lost.event_type),
        lost.id,
        lost.frame,
        event_type_e'(miss.event_type),
        miss.id,
        miss.frame
        ));
    if (owner >= 0) next[owner]++;
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(next[c] == reports[c].size(), $sformatf(
          "channel %0d: events of %0d lost bookings in order, %0d reported",
          c,
          next[c],
          reports[c].size()
          ));
  end
endtask

// Take 40 lost bookings a channel, first on one channel and then on every channel at once,
// with the counters slow to take misses. Their frames lie far ahead, so that no seal or restart
// of this test meets them.
task automatic test_lost_many();
  $display("[%0d ch] test lost many: 40 lost bookings a channel, more than the buffer holds",
           NUM_CHANNELS);
  random_miss_ready = 1;
  for (int channels = 1; channels <= NUM_CHANNELS; channels++) begin
    lost_report_t reports[2][$];
    int first;
    int total = 0;
    for (int c = 0; c < channels; c++) begin
      lost_reports(c, 40, frame_now + 1000 + 100 * channels, reports[c]);
      total += reports[c].size();
    end
    first = event_log.size();
    fork
      offer_lost(0, reports[0]);
      begin
        if (channels > 1) offer_lost(1, reports[1]);
      end
    join
    wait_events(first + 2 * total);
    $display("[%0d ch]   %0d lost bookings on %0d channels raised %0d events", NUM_CHANNELS, total,
             channels, event_log.size() - first);
    check(event_log.size() == first + 2 * total, $sformatf(
          "%0d events for %0d lost bookings", event_log.size() - first, total));
    check_lost_events(first, reports);
    check_misses("many lost bookings");
  end
  random_miss_ready = 0;
endtask

// Wait until the events of the lost bookings have been raised
task automatic wait_events(int count);
  int guard = 0;
  while ((event_log.size() < count) && (guard < 5000)) begin
    @(negedge clk);
    guard++;
  end
  cycles(50);
endtask

// A lost booking held back by a full buffer is counted when it is taken, and a restart after it
// counts only the sealed bookings that no report took
task automatic test_lost_restart();
  cts_model::region_t region;
  lost_report_t reports[2][$];
  lost_report_t ahead[$];
  int index = -1;
  int first;

  $display("[%0d ch] test lost restart: sealed bookings lost behind a full buffer, then a restart",
           NUM_CHANNELS);
  next_frame();
  region = region_of(0, 13);
  foreach (tables[0][i]) begin
    if ((tables[0][i].kind == PERIODIC_FRONTHAUL) && (int'(tables[0][i].queue) == 13)) index = i;
  end
  for (longint f = model.seal[0] + 1; f <= frame_now + 6; f++) begin
    expect_verdict(by_word(13, 80, f, 30100 + longint'(model.words_of(region, f))), 1,
                   REASON_ADMITTED, f, "booking before the losses");
  end
  for (int i = 0; i < 4; i++) next_frame();

  // Queue the losses of the sealed frames after the receiver frame behind 40 others
  lost_reports(0, 40, frame_now + 1000, reports[0]);
  for (longint f = frame_now + 2; f <= model.seal[0]; f++) begin
    reports[0].push_back('{index: index, frame: f, queue: 13});
  end
  $display("[%0d ch]   frames %0d to %0d of queue 13 lost behind 40 others", NUM_CHANNELS,
           frame_now + 2, model.seal[0]);
  random_miss_ready = 1;
  first = event_log.size();
  offer_lost(0, reports[0]);
  wait_events(first + 2 * reports[0].size());
  check_lost_events(first, reports);
  random_miss_ready = 0;

  // Restart in the receiver frame, which leaves the sealed frames unreached
  @(negedge clk);
  timeline_restart = 1'b1;
  @(negedge clk);
  timeline_restart = 1'b0;
  model.restart();
  for (int c = 0; c < 2; c++) begin
    planned[c].delete();
    windows_end[c] = 0;
  end
  wait_open();
  check_misses("restart after lost bookings");
  set_rx_frame(0);
  publish_snapshot(0, 0, 1'b1, step_count);
  next_frame();
  next_frame();
endtask

task automatic test_reset_traffic();
  $display("[%0d ch] test reset under traffic", NUM_CHANNELS);
  for (int i = 0; i < 6; i++) send(far(10, 400), 0, 1, 0, i > 0);
  @(negedge clk);
  rst_n = 1'b0;
  pending.delete();
  inserted_at.delete();
  offered_at.delete();
  model = new(NUM_CHANNELS);
  model.drift = longint'(config_active.drift_margin);
  for (int c = 0; c < 2; c++) begin
    planned[c].delete();
    windows_end[c] = 0;
  end
  table_regions[0].delete();
  table_regions[1].delete();
  tables[0].delete();
  tables[1].delete();
  port_misses.delete();
  event_frames.delete();
  event_misses.delete();
  event_lost.delete();
  cycles(3);
  @(negedge clk);
  rst_n = 1'b1;
  check(!coop_ready, "port closed in the first cycle after reset");
  wait_open();
  publish_snapshot(frame_now, 0, 1'b1, step_count);
  send(far(10, 400));
  settle();
  check(last_verdict.reason == REASON_UNKNOWN_QUEUE, "tables empty after reset");
  check_table();
endtask

// ---------------------------------------------------------------------------
// Slots handed to another queue while sealed frames hold their bookings
// ---------------------------------------------------------------------------

localparam int FULL_QUEUE = 400;
localparam int FULL_ONU = 30;
localparam int HANDED_INDEX = 40;
localparam int NEWCOMER_QUEUE = 500;
localparam int NEWCOMER_ONU = 40;

periodic_entry_t plan_full[2][$];
int handed_owner;
int newcomers = 0;

function automatic int full_offset(int index);
  return 100 + 700 * index;
endfunction

// Fill every slot: 64 queues of 8 ONUs, one entry each on channel 0
task automatic test_full_setup();
  $display("[%0d ch] test full setup: 64 fronthaul queues hold every slot", NUM_CHANNELS);
  plan_full[0].delete();
  plan_full[1].delete();
  fh_queues.delete();
  for (int i = 0; i < FH_QUEUES; i++) begin
    plan_full[0].push_back(
        entry(PERIODIC_FRONTHAUL, FULL_QUEUE + i, FULL_ONU + i / 8, full_offset(i), 600, 0, 0));
    fh_queues.push_back(FULL_QUEUE + i);
  end
  handed_owner = FULL_QUEUE + HANDED_INDEX;
  commit_tables(plan_full);
  final_sweep();
  next_frame();
  next_frame();
  check_table();
endtask

// Book one request of the handed entry's queue into each frame from first on
task automatic book_handed(longint first, int count);
  cts_model::region_t region;
  region = region_of(0, handed_owner);
  for (longint f = first; f < first + count; f++) begin
    expect_verdict(
        by_word(
        handed_owner, 80, f, full_offset(HANDED_INDEX) + 100 + longint'(model.words_of(region, f))),
        1, REASON_ADMITTED, f, $sformatf("queue %0d books frame %0d", handed_owner, f));
  end
endtask

// Give the handed entry, same offset and length, to a new queue of an ONU
// without fronthaul entries. A final sweep first debits the sealed words of
// the queue that leaves, so that its slot owes nothing, and another one
// gives the new queue its mirror.
task automatic hand_over();
  int leaving;
  int newcomer;
  int slot_before;
  int slot_after;

  leaving  = handed_owner;
  newcomer = NEWCOMER_QUEUE + newcomers;
  find_slot(leaving, slot_before);
  final_sweep();
  plan_full[0][HANDED_INDEX] = entry(PERIODIC_FRONTHAUL, newcomer, NEWCOMER_ONU + newcomers,
                                     full_offset(HANDED_INDEX), 600, 0, 0);
  foreach (fh_queues[i]) begin
    if (fh_queues[i] == leaving) fh_queues[i] = newcomer;
  end
  commit_tables(plan_full);
  find_slot(newcomer, slot_after);
  $display("[%0d ch]   queue %0d takes slot %0d from queue %0d with the seal at frame %0d",
           NUM_CHANNELS, newcomer, slot_after, leaving, model.seal[0]);
  check((slot_before >= 0) && (slot_after == slot_before), $sformatf(
        "queue %0d in slot %0d, queue %0d held slot %0d", newcomer, slot_after, leaving, slot_before
        ));
  handed_owner = newcomer;
  newcomers++;
  final_sweep();
  check_misses("hand over");
endtask

// Restart in the receiver frame and start the new timeline
task automatic restart_timeline(string where);
  @(negedge clk);
  timeline_restart = 1'b1;
  @(negedge clk);
  timeline_restart = 1'b0;
  model.restart();
  for (int c = 0; c < 2; c++) begin
    planned[c].delete();
    windows_end[c] = 0;
  end
  wait_open();
  check_misses(where);
  set_rx_frame(0);
  publish_snapshot(0, 0, 1'b1, step_count);
  next_frame();
  next_frame();
endtask

// Misses of one queue in one frame, as the events gave them
function automatic int misses_at(int queue, longint frame);
  string key = $sformatf("%0d@%0d", queue, frame & 16'hFFFF);
  return event_frames.exists(key) ? event_frames[key] : 0;
endfunction

// Four sealed bookings of a queue whose slot a commit gives to another
// queue are its misses at a restart
task automatic test_restart_handed();
  longint first;
  int leaving;
  int before_leaving;
  int before_newcomer;

  $display("[%0d ch] test restart handed: sealed bookings of a queue that left its slot",
           NUM_CHANNELS);
  first   = model.seal[0] + 1;
  leaving = handed_owner;
  book_handed(first, 4);
  for (int i = 0; i < 4; i++) next_frame();
  check(model.seal[0] >= first + 3, "the four booked frames are sealed");
  hand_over();
  before_leaving  = count_of(event_misses, leaving);
  before_newcomer = count_of(event_misses, handed_owner);
  $display("[%0d ch]   restart in frame %0d with frames %0d to %0d sealed for queue %0d",
           NUM_CHANNELS, frame_now, first, first + 3, leaving);
  restart_timeline("restart after a hand over");
  check(count_of(event_misses, leaving) - before_leaving == 4, $sformatf(
        "misses of queue %0d that made the bookings: got %0d want 4",
        leaving,
        count_of(
            event_misses, leaving
        ) - before_leaving
        ));
  check(count_of(event_misses, handed_owner) == before_newcomer, $sformatf(
        "misses of queue %0d that holds the slot now: got %0d want 0",
        handed_owner,
        count_of(
            event_misses, handed_owner
        ) - before_newcomer
        ));
endtask

// One slot changes owner twice within MAX_LEAD frames, and each of its
// three queues keeps the miss of its own sealed booking
task automatic test_restart_handed_twice();
  int queues[3];
  longint frames[3];
  int earlier[3];
  int got;

  $display("[%0d ch] test restart handed twice: one slot with three owners in three frames",
           NUM_CHANNELS);
  for (int i = 0; i < 3; i++) begin
    queues[i] = handed_owner;
    frames[i] = model.seal[0] + 1;
    book_handed(frames[i], 1);
    next_frame();
    if (i < 2) hand_over();
  end
  check(frames[2] - frames[0] < MAX_LEAD, "three owners within MAX_LEAD frames");
  for (int i = 0; i < 3; i++) earlier[i] = misses_at(queues[i], frames[i]);
  restart_timeline("restart after two hand overs");
  for (int i = 0; i < 3; i++) begin
    got = misses_at(queues[i], frames[i]) - earlier[i];
    $display("[%0d ch]   queue %0d: %0d miss in frame %0d", NUM_CHANNELS, queues[i], got,
             frames[i]);
    check(got == 1, $sformatf(
          "miss of queue %0d in frame %0d: got %0d want 1", queues[i], frames[i], got));
  end
endtask

// Two commits with no seal between them split the frames at the same frame,
// and the queue that booked before both keeps its miss
task automatic test_restart_handed_at_once();
  longint frame;
  int booker;
  int earlier;
  int got;

  $display("[%0d ch] test restart handed at once: two hand overs with no seal between",
           NUM_CHANNELS);
  frame  = model.seal[0] + 1;
  booker = handed_owner;
  book_handed(frame, 1);
  next_frame();
  hand_over();
  hand_over();
  earlier = misses_at(booker, frame);
  restart_timeline("restart after two hand overs at one seal");
  got = misses_at(booker, frame) - earlier;
  check(got == 1, $sformatf("miss of queue %0d in frame %0d: got %0d want 1", booker, frame, got));
endtask

// A lost map of a frame sealed before the hand over reports the queue that booked it
task automatic test_lost_handed();
  longint frame;
  int leaving;
  int before_leaving;

  $display("[%0d ch] test lost handed: a lost booking of a queue that left its slot", NUM_CHANNELS);
  frame   = model.seal[0] + 1;
  leaving = handed_owner;
  book_handed(frame, 1);
  next_frame();
  hand_over();
  before_leaving = count_of(event_lost, leaving);
  @(negedge clk);
  booking_lost_valid[0] = 1'b1;
  booking_lost[0] = '{entry: entry_index_t'(HANDED_INDEX), frame: frame_t'(frame)};
  model.booking_lost(0, HANDED_INDEX, frame);
  @(negedge clk);
  booking_lost_valid[0] = 1'b0;
  check_misses("lost after a hand over");
  check(count_of(event_lost, leaving) - before_leaving == 1, $sformatf(
        "lost bookings of queue %0d in frame %0d: got %0d want 1",
        leaving,
        frame,
        count_of(
            event_lost, leaving
        ) - before_leaving
        ));
endtask

// ---------------------------------------------------------------------------
// Counts that follow their queue when a commit moves its slot
// ---------------------------------------------------------------------------

// Let the next new queue take part in the final sweeps, so that it has a
// credit before it takes a slot
task automatic prepare_newcomer(int credit, output int newcomer);
  newcomer = NEWCOMER_QUEUE + newcomers;
  fh_queues.push_back(newcomer);
  mirror_credit[newcomer] = credit;
  final_sweep();
endtask

// Give the handed entry, same offset and length, to the prepared queue. The
// queue that leaves keeps its place in the final sweeps.
task automatic give_slot(output int leaving, output int newcomer);
  int slot_before;
  int slot_after;

  leaving  = handed_owner;
  newcomer = NEWCOMER_QUEUE + newcomers;
  find_slot(leaving, slot_before);
  plan_full[0][HANDED_INDEX] = entry(PERIODIC_FRONTHAUL, newcomer, NEWCOMER_ONU + newcomers,
                                     full_offset(HANDED_INDEX), 600, 0, 0);
  commit_tables(plan_full);
  find_slot(newcomer, slot_after);
  $display("[%0d ch]   queue %0d takes slot %0d from queue %0d, which owes %0d words",
           NUM_CHANNELS, newcomer, slot_after, leaving, model.value(model.outstanding, leaving));
  check((slot_before >= 0) && (slot_after == slot_before), $sformatf(
        "queue %0d in slot %0d, queue %0d held slot %0d", newcomer, slot_after, leaving, slot_before
        ));
  handed_owner = newcomer;
  newcomers++;
endtask

// Request 25 words of the handed entry's queue in a frame
task automatic book_newcomer(longint frame, string what);
  expect_verdict(by_word(handed_owner, 200, frame, full_offset(HANDED_INDEX) + 100), 1,
                 REASON_ADMITTED, frame, what);
endtask

// A queue that takes a slot of a full table at a swap without a build reads
// its own credit and books at once
task automatic test_handed_credit();
  int leaving;
  int newcomer;
  logic [31:0] credit;
  int slot;

  $display("[%0d ch] test handed credit: a new queue in a full table keeps its swept credit",
           NUM_CHANNELS);
  prepare_newcomer(1200, newcomer);
  give_slot(leaving, newcomer);
  find_slot(newcomer, slot);
  table_read(slot, 1, credit);
  check(credit == 32'd1200, $sformatf(
        "mirror of queue %0d after the swap: got %0d want 1200", newcomer, credit));
  book_newcomer(model.seal[0] + 2, $sformatf("queue %0d books after the swap", newcomer));
  check_table();
endtask

// Sealed words of the queue that leaves are debited from it at its next final sweep
task automatic test_handed_sealed();
  int leaving;
  int newcomer;
  longint frame;

  $display("[%0d ch] test handed sealed: a queue that leaves its slot keeps its sealed words",
           NUM_CHANNELS);
  prepare_newcomer(1500, newcomer);
  frame = model.seal[0] + 1;
  book_handed(frame, 1);
  next_frame();
  check((model.seal[0] >= frame) && (model.value(model.sealed, handed_owner) > 0),
        "the booked frame is sealed and not yet debited");
  give_slot(leaving, newcomer);
  check_table();
  final_sweep();
  check(model.value(model.sealed, leaving) == 0, $sformatf(
        "sealed words of queue %0d debited", leaving));
  check_table();
endtask

// A frame before E that is sealed after the swap counts for the queue that booked it
task automatic test_handed_late_seal();
  int leaving;
  int newcomer;
  longint first;
  longint effective;

  $display("[%0d ch] test handed late seal: frames before E sealed after the swap", NUM_CHANNELS);
  next_frame();
  prepare_newcomer(1800, newcomer);
  first = model.seal[0] + 1;
  effective = first + 2;
  book_handed(first, 2);
  accept_commit(effective);
  give_slot(leaving, newcomer);
  check_table();

  // Sweep once before the new queue books, so that only the late seals are at stake
  final_sweep();
  book_newcomer(effective, $sformatf("queue %0d books frame E", newcomer));
  while (model.seal[0] < effective + 1) begin
    next_frame();
    check_table();
  end
  final_sweep();
  check_table();
  check((model.value(model.outstanding, leaving) == 0) && (model.value(model.sealed, leaving) == 0),
        $sformatf("queue %0d owes nothing once its frames are debited", leaving));
endtask

// A seal that skips a frame drops the booking of the queue that left, and
// the words come off its count, never off the new queue's
task automatic test_handed_release();
  int leaving;
  int newcomer;
  longint frame;
  longint effective;
  int newcomer_words;

  $display("[%0d ch] test handed release: a dropped booking of the queue that left its slot",
           NUM_CHANNELS);
  next_frame();
  prepare_newcomer(2100, newcomer);
  frame = model.seal[0] + 2;
  effective = frame + 2;
  book_handed(frame, 1);
  accept_commit(effective);
  give_slot(leaving, newcomer);

  // Sweep once before the new queue books, so that only the dropped booking is at stake
  final_sweep();
  book_newcomer(effective + 1, $sformatf("queue %0d books after E", newcomer));
  newcomer_words = model.value(model.outstanding, newcomer);
  check(newcomer_words > 0, "the new queue owes words");
  seal(0, frame + 1);
  wait_open();
  cycles(200);
  check_misses("skip after a hand over");
  check_table();
  check(model.value(model.outstanding, newcomer) == newcomer_words, $sformatf(
        "outstanding words of queue %0d unchanged by the drop", newcomer));
  check(model.value(model.outstanding, leaving) == 0, $sformatf(
        "dropped words of queue %0d leave its own count", leaving));
  while (model.seal[0] < effective + 2) next_frame();
  final_sweep();
  check_table();
endtask

assign passed_o  = passed;
assign failed_o  = failed;
assign latency_o = latency_max;

initial begin
  done_o = 1'b0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    fh_entry[c] = '0;
    window_plan[c] = '0;
    seal_frame[c] = '0;
    booking_ref[c] = '0;
    booking_lost[c] = '0;
  end
  #1;
  wait (start_i);
  config_active.drift_margin = 3'd2;
  model = new(NUM_CHANNELS);
  model.drift = 2;
  build_plans();
  test_reset();
  test_setup();
  test_table_word();
  test_reasons();
  test_earliest();
  test_back_to_back();
  test_rate();
  test_rate_sweep();
  test_step();
  test_seal_race();
  test_commit();
  test_lost();
  test_gap();
  test_commit_frame();
  test_commit_races();
  test_burst_at_seal();
  test_slices();
  test_in_flight();
  test_eqd_hold();
  test_backpressure();
  test_random();
  test_restart();
  test_restart_sealed();
  test_lost_many();
  test_lost_restart();
  test_reset_traffic();
  test_full_setup();
  test_restart_handed();
  test_restart_handed_twice();
  test_restart_handed_at_once();
  test_lost_handed();
  test_handed_credit();
  test_handed_sealed();
  test_handed_late_seal();
  test_handed_release();
  $display("[%0d ch] %0d verdicts checked, maximum verdict latency %0d cycles", NUM_CHANNELS,
           verdicts_seen, latency_max);
  $display("[%0d ch] maximum insertion delay %0d cycles after arrival", NUM_CHANNELS,
           insertion_max);
  $display("[%0d ch] maximum verdict latency without stalled verdict cycles %0d cycles",
           NUM_CHANNELS, counted_max);
  foreach (reasons[r]) begin
    $display("[%0d ch]   %-22s %0d verdicts", NUM_CHANNELS, verdict_reason_e'(r), reasons[r]);
  end
  for (int r = 0; r <= 10; r++) begin
    check(reasons.exists(r), $sformatf("reason %0d never given", r));
  end
  $display("[%0d ch] finished after %0d cycles, request beats waited at most %0d cycles",
           NUM_CHANNELS, run_cycles, stall_max);
  done_o = 1'b1;
end
