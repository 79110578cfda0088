// Deadline misses of fronthaul bookings at a timeline restart

localparam int unsigned DEADLINE_QUEUE = 0;
localparam int unsigned DEADLINE_ONU = 0;
localparam int unsigned DEADLINE_OFFSET = 10_000;
localparam int unsigned DEADLINE_LENGTH = 1_000;
localparam int unsigned DEADLINE_SLACK = 2_000;
localparam int unsigned DEADLINE_FIRST = 2;

// Book one request of a queue whose only entry starts at offset into a frame, with a deadline
// that only that frame's occurrence meets, and check that it lands there
task automatic deadline_book(longint unsigned frame, int unsigned queue = DEADLINE_QUEUE,
                             int unsigned offset = DEADLINE_OFFSET);
  verdict_rec_t verdict;
  longint unsigned latency;
  int unsigned words;
  words = $urandom_range(50, 20);
  coop_post(queue, words, coop_ns_until(frame, offset + words + DEADLINE_SLACK));
  u_du.wait_verdict(verdict, latency);
  check(verdict.admit && verdict.frame == rframe_t'(frame), $sformatf(
        "request of %0d words of queue %0d booked into frame %0d, verdict %016h",
        words,
        queue,
        frame,
        64'(verdict)
        ));
endtask

// Count the EVT_DEADLINE_MISS events of queue 0 that the host read from a position on
function automatic int unsigned deadline_events(int unsigned from);
  int unsigned count;
  count = 0;
  for (int i = from; i < host_events.size(); i++) begin
    if (host_events[i].kind == EVT_DEADLINE_MISS && host_events[i].id == DEADLINE_QUEUE) count++;
  end
  return count;
endfunction

// Book every frame from R + 2 to R + 16, then restart the timeline delay frames after R, after a
// given word of that frame. The frames up to R + L are sealed before R, so they are booked L - 1
// frames earlier. With hold set, the framer takes the last beat of the map built at the tick of
// the reset frame two cycles after the pin falls, so that map commits while the word domain is in
// reset and its replay waits for the restart.
task automatic deadline_round(int unsigned lead, int unsigned delay, int unsigned word,
                              int unsigned reset_words, bit hold);
  longint unsigned receiver;
  longint unsigned drop_cycle;
  longint unsigned frame;
  int unsigned misses_before;
  int unsigned misses_after;
  int unsigned modelled_before;
  int unsigned modelled;
  int unsigned host_from;
  int unsigned booked_after;
  string held;
  string label;

  held = hold ? ", map replay held to the reset" : "";
  label = $sformatf(
      "restart_deadline: lead %0d, reset %0d words at word %0d of R + %0d%s",
      lead,
      reset_words,
      word,
      delay,
      held
  );
  info(label);

  // Building is off on entry, so a tick puts the lead in force for the first build
  reg_write(REG_MAP_LEAD, 32'(lead));
  wait_ticks(1);
  set_enable(1);
  wait_ticks(1);

  // Book the frames that R seals already, then the rest at R
  u_du.wait_safe();
  receiver = longint'(current_frame) + lead - 1;
  for (
      longint unsigned f = receiver + DEADLINE_FIRST; f <= current_frame + BOOKING_HORIZON; f++
  ) begin
    deadline_book(f);
  end
  wait_ticks(lead - 1);
  u_du.wait_safe();
  check(current_frame == receiver, $sformatf(
        "restart_deadline: second bookings in frame %0d, R is %0d", current_frame, receiver));
  for (
      longint unsigned f = current_frame + BOOKING_HORIZON + 2 - lead;
      f <= current_frame + BOOKING_HORIZON;
      f++
  ) begin
    deadline_book(f);
  end
  u_du.wait_all_verdicts();
  host_drain_once();
  host_from = host_events.size();
  coop_read_misses(DEADLINE_QUEUE, misses_before);
  modelled_before = model.queue_deadline_misses(DEADLINE_QUEUE);

  // Reach the reset frame, and hold the map built there when asked
  wait_ticks(delay);
  drop_cycle = frame_start_cycle + longint'(word) * FRAME_CORE_CYCLES / FRAME_WORDS;
  if (hold) begin
    frame = model.last_built_frame();
    env.sinks[0].hold_last(frame, 0, 0, drop_cycle + 2);
  end
  booked_after = receiver + BOOKING_HORIZON - current_frame;
  restart_at(drop_cycle, 0, reset_words);
  u_host.tick_guard = 1;
  set_enable(0);
  if (hold) begin
    check(!env.sinks[0].hold_armed && env.sinks[0].hold_taken_cycle < restart_cycle, $sformatf(
          "%s: channel 0 took the last beat of frame %0d before the restart", label, frame));
    env.sinks[0].hold_armed = 0;
  end

  // Let the replays and the first tick of the new timeline pass, then read the count
  wait_ticks(1);
  wait_core(REPLAY_DRAIN_CYCLES);
  coop_read_misses(DEADLINE_QUEUE, misses_after);
  host_drain_once();
  modelled = model.queue_deadline_misses(DEADLINE_QUEUE) - modelled_before;
  check(modelled == booked_after, $sformatf(
        "%s: the model counts %0d misses for %0d booked frames after the receiver frame",
        label,
        modelled,
        booked_after
        ));
  check(misses_after - misses_before == modelled, $sformatf(
        "%s: queue %0d deadline misses rose by %0d, model %0d",
        label,
        DEADLINE_QUEUE,
        misses_after - misses_before,
        modelled
        ));
  check(deadline_events(host_from) == modelled, $sformatf(
        "%s: %0d EVT_DEADLINE_MISS of queue %0d, model %0d",
        label,
        deadline_events(
            host_from
        ),
        DEADLINE_QUEUE,
        modelled
        ));

  // Make the time of day valid again for the next round
  coop_load_time();
endtask

// A fronthaul entry of queue 0 on channel 0 in every frame with one request booked into each
// frame from R + 2 to R + 16, then a word reset alone one to three frames after R. Each booked
// occurrence after the receiver frame counts one deadline miss at the restart, those sealed into
// built maps included, and none counts again at a replay. Lead, reset length and timing vary over
// the rounds. +deadline_rounds gives the number of rounds, 4 unless given, and +deadline_lead the
// lead of the first, 3 unless given, each later round one frame more.
task automatic test_restart_deadline();
  int unsigned rounds;
  int unsigned lead;
  setup_profiles();
  reg_write(REG_FRONTHAUL_MARGIN, 32'(env.tables.drift_margin_written + 1));
  add_random_onu(DEADLINE_ONU, 0, 2'b01);

  // Polled best-effort traffic of one more ONU, so that strobes come while no booking is due
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  add_random_onu(DEADLINE_ONU + 1, 1, channels_of(DEADLINE_ONU + 1));
  add_queue(DEADLINE_QUEUE + 2, DEADLINE_ONU + 1, TIER_BEST_EFFORT, policy_of(
            channels_of(DEADLINE_ONU + 1), DEADLINE_QUEUE + 2), 16, 0, 1200, 0, 600, 3000);
  coop_add_queue(DEADLINE_QUEUE, DEADLINE_ONU, 4000, 32_000);
  add_periodic(0, 0, PERIODIC_FRONTHAUL, DEADLINE_QUEUE, DEADLINE_ONU, DEADLINE_OFFSET,
               DEADLINE_LENGTH);
  reg_write(REG_MAP_LEAD, 32'd3);
  start_building();
  start_host_drain();
  coop_load_time();

  // Let the first EqD update of the ONU end its admission hold, then stop building
  for (int t = 0; t < 8 && !(model.eqd_settled() && !model.eqd_hold[0][DEADLINE_ONU]); t++) begin
    wait_ticks(1);
  end
  check(model.eqd_settled() && !model.eqd_hold[0][DEADLINE_ONU],
        "restart_deadline: the EqD of the fronthaul ONU settled");
  set_enable(0);
  wait_ticks(1);

  if (!$value$plusargs("deadline_rounds=%d", rounds)) rounds = 4;
  if (!$value$plusargs("deadline_lead=%d", lead)) lead = 3;
  for (int r = 0; r < rounds; r++) begin
    deadline_round(lead + r, 1 + $urandom_range(2, 0), $urandom_range(30_000, 6_000),
                   $urandom_range(30, 3), r % 2);
  end
  check(env.coop.admitted == rounds * (BOOKING_HORIZON - 1), $sformatf(
        "restart_deadline: %0d requests admitted, %0d booked",
        env.coop.admitted,
        rounds * (BOOKING_HORIZON - 1)
        ));
  coop_expect_targets(rounds * (BOOKING_HORIZON - 1));
  expect_outcomes(rounds * NUM_CHANNELS, 0, 0);
  expect_strobes();
endtask
