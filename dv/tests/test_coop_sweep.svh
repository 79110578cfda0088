// Rate check across the final sweep and the fronthaul queue table

localparam bit [15:0] TABLE_FRONTHAUL = 16'h1400;
localparam int unsigned SWEEP_QUEUE = 100;
localparam int unsigned SWEEP_ONU = 19;
localparam int unsigned SWEEP_OFFSET = 10_000;
localparam int unsigned SWEEP_LENGTH = 9_000;

// Give one fronthaul queue an occurrence in every frame on each of its ONU's channels
task automatic sweep_add_fronthaul(int unsigned queue, int unsigned onu, int unsigned offset,
                                   int unsigned length, int unsigned max_words,
                                   int unsigned burst_words);
  bit [1:0] channels;
  channels = channels_of(onu);
  add_onu(onu, 3, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
  coop_add_queue(queue, onu, max_words, burst_words);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (!channels[c]) continue;
    add_periodic(c, coop_next_entry[c], PERIODIC_FRONTHAUL, queue, onu, offset + 500 * c, length);
    coop_next_entry[c]++;
  end
endtask

// Book the words the rate check leaves a queue, with deadlines spread over every open frame,
// until its mirror equals its outstanding count
task automatic sweep_fill(int unsigned queue, int unsigned offset, int unsigned length);
  longint room;
  longint unsigned frame;
  int unsigned words;
  u_du.wait_safe();
  room = model.rate_room(queue);
  for (int i = 0; i < 64 && room > 0; i++) begin
    words = $urandom_range(400, 50);
    if (longint'(words) > room) words = int'(room);
    frame = $urandom_range(current_frame + BOOKING_HORIZON, model.last_built_frame() + 1);
    coop_post(queue, words, coop_ns_until(frame, offset + length + 600));
    u_du.wait_sent();
    room = model.rate_room(queue);
  end
  u_du.wait_all_verdicts();
endtask

// Give the address of the credit mirror of a queue in the fronthaul queue table, or 0
task automatic sweep_mirror_address(int unsigned queue, output bit [15:0] address);
  bit [31:0] data;
  address = '0;
  for (int s = 0; s < FH_QUEUES; s++) begin
    reg_read(16'(TABLE_FRONTHAUL + s * 16), data);
    if (data[31] && data[9:0] == queue) address = 16'(TABLE_FRONTHAUL + s * 16 + 4);
  end
  check(address != '0, $sformatf("coop_sweep: queue %0d holds a fronthaul slot", queue));
endtask

// Poll a credit mirror from now on and give the core cycle after the tick in which it is seen to
// change, to the few cycles of a table read, or 0 when it does not change by cycle 6,000
task automatic sweep_mirror_cycle(bit [15:0] address, output int unsigned cycles);
  bit [31:0] data;
  bit [31:0] first;
  cycles = 0;
  reg_read(address, first);
  while (cycles == 0 && core_cycle < frame_start_cycle + 6000) begin
    reg_read(address, data);
    if (data != first) cycles = int'(core_cycle - frame_start_cycle);
  end
endtask

// One fronthaul queue with service interval 1 books its full rate every frame, so each final
// sweep debits sealed words while the mirror equals the outstanding count. After each tick a
// train of requests arrives while the sweep may run. Each request asks one word more than the
// rate check leaves before and after the sweep, so the model refuses it as RATE_EXCEEDED on
// either side. Where the sealed words exceed the words the sweep gives back, a rate check that
// took the sealed words off the outstanding count before the mirror changes would admit it.
// The train starts a step later in each frame where that can happen, from 200 cycles before the
// cycle in which the mirror is seen to take the swept credit in an earlier frame, or from cycle
// 1,330 when three frames whose mirror changes do not show that cycle. It asks for a deadline two frames after the frame being built, so that words it
// should not get are sealed and checked against the credit within a few frames.
task automatic test_coop_sweep();
  localparam int unsigned PROBES = 24;
  localparam int unsigned FIRST_CYCLE = 1_330;
  localparam int unsigned LEAD_CYCLES = 200;
  localparam int unsigned STEP_CYCLES = 48;
  localparam int unsigned STEPS = 6;
  int unsigned first_cycle;
  int unsigned mirror_cycle;
  int unsigned polls;
  bit mirror_moves;
  bit [15:0] mirror_address;
  int unsigned rate;
  int unsigned burst;
  int unsigned frames;
  int unsigned decisive;
  int unsigned debiting;
  int unsigned probes;
  int unsigned start;
  longint room_before;
  longint room_after;
  longint sealed;
  longint words;
  longint deadline_ns;
  verdict_rec_t verdict;
  longint unsigned latency;

  if (!$value$plusargs("sweep_frames=%d", frames)) frames = 40;
  rate  = $urandom_range(4000, 2000);
  burst = $urandom_range(2 * rate, rate);
  setup_profiles();
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  coop_next_entry[0] = 0;
  coop_next_entry[1] = 0;
  sweep_add_fronthaul(SWEEP_QUEUE, SWEEP_ONU, SWEEP_OFFSET, SWEEP_LENGTH, rate, burst);
  info($sformatf(
       "coop_sweep: queue %0d refills %0d words a frame up to %0d", SWEEP_QUEUE, rate, burst));
  start_building();
  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);

  u_du.wait_safe();
  sweep_mirror_address(SWEEP_QUEUE, mirror_address);
  first_cycle = FIRST_CYCLE;
  polls = (mirror_address == '0) ? 3 : 0;

  decisive = 0;
  debiting = 0;
  probes = 0;
  for (int f = 0; f < frames && decisive < STEPS; f++) begin
    sweep_fill(SWEEP_QUEUE, SWEEP_OFFSET, SWEEP_LENGTH);
    room_after = model.rate_room(SWEEP_QUEUE);
    check(room_after == 0, $sformatf(
          "coop_sweep: queue %0d booked up to its mirror, %0d words left", SWEEP_QUEUE, room_after
          ));

    // Place the trains around the cycle in which the mirror takes the swept credit, seen in a
    // frame whose sweep changes the mirror
    wait_ticks(1);
    mirror_moves = model.credit_mirror(SWEEP_QUEUE) !=
        model.credit_mirror_before_sweep(SWEEP_QUEUE);
    if (polls < 3 && mirror_moves) begin
      sweep_mirror_cycle(mirror_address, mirror_cycle);
      polls = (mirror_cycle > TICK_SETTLE + LEAD_CYCLES + 100) ? 3 : polls + 1;
      if (polls == 3 && mirror_cycle > TICK_SETTLE + LEAD_CYCLES + 100) begin
        first_cycle = mirror_cycle - LEAD_CYCLES;
      end
      info($sformatf(
           "coop_sweep: mirror of queue %0d seen to change %0d core cycles after the tick of frame %0d, trains from cycle %0d",
           SWEEP_QUEUE,
           mirror_cycle,
           current_frame,
           first_cycle
           ));
      continue;
    end

    // Size the train from the model once it has run the sweep of this tick
    room_before = model.rate_room_before_sweep(SWEEP_QUEUE);
    room_after = model.rate_room(SWEEP_QUEUE);
    sealed = longint'(model.swept_words(SWEEP_QUEUE));
    words = ((room_before > room_after) ? room_before : room_after) + 1;
    if (words < 1) words = 1;
    if (sealed > 0) debiting++;
    start = first_cycle + (decisive % STEPS) * STEP_CYCLES;
    deadline_ns = coop_ns_until(model.last_built_frame() + 2, SWEEP_OFFSET + SWEEP_LENGTH + 600);
    while (core_cycle < frame_start_cycle + start) @(negedge clk_core);
    for (int i = 0; i < PROBES; i++) begin
      coop_post(SWEEP_QUEUE, int'(words), deadline_ns);
    end
    for (int i = 0; i < PROBES; i++) begin
      u_du.wait_verdict(verdict, latency);
      check(!verdict.admit && verdict.reason == REASON_RATE_EXCEEDED, $sformatf(
            "coop_sweep: request of %0d words sent %0d core cycles after the tick of frame %0d, rate room %0d before the sweep and %0d after it, %0d sealed words debited: verdict %016h",
            words,
            start,
            current_frame,
            room_before,
            room_after,
            sealed,
            64'(verdict)
            ));
    end
    u_du.wait_all_verdicts();
    probes += PROBES;
    if (room_before + sealed >= words) begin
      info($sformatf(
           "coop_sweep: frame %0d, %0d requests of %0d words from cycle %0d after the tick, %0d sealed words debited",
           current_frame,
           PROBES,
           words,
           start,
           sealed
           ));
      decisive++;
    end
  end
  check(decisive == STEPS, $sformatf(
        "coop_sweep: %0d of %0d train starts met a sweep whose sealed words exceed the rate room",
        decisive,
        STEPS
        ));
  check(debiting >= decisive, $sformatf(
        "coop_sweep: %0d final sweeps debited sealed words", debiting));
  info($sformatf("coop_sweep: %0d requests sent across the final sweep", probes));

  // Let the frames the last train could book be sealed and checked against the credit
  wait_ticks(4);
  check(env.coop.credit_checks > 0, "fronthaul words checked against credit");
  coop_expect_targets(decisive);
endtask

function automatic bit listed(int unsigned values[$], int unsigned value);
  foreach (values[i]) if (values[i] == value) return 1;
  return 0;
endfunction

// Compare every slot of the fronthaul queue table with the model
task automatic check_fronthaul_table(string label, int unsigned queues[$]);
  bit [31:0] data;
  int unsigned slot_of[int unsigned];
  int unsigned queue;
  int unsigned expected;
  bit [15:0] address;
  for (int s = 0; s < FH_QUEUES; s++) begin
    address = 16'(TABLE_FRONTHAUL + s * 16);
    reg_read(address, data);
    check(data[30:10] == '0, $sformatf(
          "%s: fronthaul slot %0d word 0 reads 0x%08h, reserved bits set", label, s, data));
    if (!data[31]) continue;
    queue = int'(data[9:0]);
    check(listed(queues, queue) && !slot_of.exists(queue), $sformatf(
          "%s: fronthaul slot %0d holds queue %0d", label, s, queue));
    slot_of[queue] = s;
    reg_read(16'(address + 4), data);
    expected = model.credit_mirror(queue);
    check(data == expected, $sformatf(
          "%s: queue %0d credit mirror reads %0d, model %0d", label, queue, data, expected));
    reg_read(16'(address + 8), data);
    expected = model.outstanding_words(queue);
    check(data == expected, $sformatf(
          "%s: queue %0d outstanding count reads %0d, model %0d", label, queue, data, expected));
  end
  foreach (queues[i]) begin
    check(slot_of.exists(queues[i]), $sformatf(
          "%s: fronthaul queue %0d reads as a used slot 0x8000_%04h", label, queues[i], queues[i]));
  end
endtask

// Three fronthaul queues book at random. Between builds every used slot of the fronthaul queue
// table reads its valid bit in [31], its queue in [9:0], and the model's mirror and outstanding
// count.
task automatic test_fronthaul_table();
  int unsigned queues[$];
  queues = {SWEEP_QUEUE, SWEEP_QUEUE + 1, SWEEP_QUEUE + 2};
  setup_profiles();
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  coop_next_entry[0] = 0;
  coop_next_entry[1] = 0;
  foreach (queues[k]) begin
    sweep_add_fronthaul(queues[k], SWEEP_ONU + 4 * k, SWEEP_OFFSET + 12_000 * k, 2000,
                        1000 + $urandom_range(2000, 0), 6000);
  end
  start_building();
  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);
  u_du.wait_safe();
  check_fronthaul_table("before any request", queues);
  for (int f = 0; f < 4; f++) begin
    info($sformatf("fronthaul_table: requests of frame %0d of 4", f + 1));
    coop_random_requests(queues, 12, 20, 600, 6);
    check_fronthaul_table($sformatf("after the requests of frame %0d", current_frame), queues);
    wait_ticks(1);
    u_du.wait_safe();
    check_fronthaul_table($sformatf("after the build at the tick of frame %0d", current_frame),
                          queues);
  end
  coop_expect_targets(4);
endtask
