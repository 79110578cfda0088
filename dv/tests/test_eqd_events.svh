// EqD commit timing and event order tests

localparam int unsigned NOTICE_ONU = 48;
localparam int unsigned NOTICE_OFFSET = 24_000;
localparam int unsigned ORDER_ONU = 40;
localparam int unsigned ORDER_DEADLINE = 30_000;

// One ONU per channel with a fixed burst at word NOTICE_OFFSET of every frame. The burst of map R
// arrives one word late, and the map built at tick R moves the ONU's EqD by one word. Its tlast
// beat is held until a number of words before the late delimiter, 20 or +notice_lead from 1 to 63,
// so the match of that burst lies in the words after the commit in which it may or may not change
// the tracked residual. The hold ends in the core cycle after the word it waits for, so a lead of
// 0 would put the commit after the delimiter.
task automatic test_eqd_notice();
  longint unsigned late_frame;
  longint unsigned update_frame;
  longint unsigned pulse_word;
  int unsigned onu;
  int unsigned matches_before;
  int unsigned lead;

  if (!$value$plusargs("notice_lead=%d", lead)) lead = 20;
  check(lead > 0 && lead < EQD_NOTICE_WORDS, $sformatf("delimiter %0d words after commit", lead));
  setup_profiles();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    onu = NOTICE_ONU + c;
    add_random_onu(onu, 0, 2'(1 << c));
    add_queue(onu, onu, TIER_NON_ASSURED, (c == 0) ? POLICY_CH0 : POLICY_CH1, 16, 200, 1200, 0, 600,
              0);
    add_periodic(c, 0, PERIODIC_FIXED, onu, onu, NOTICE_OFFSET, 200);
  end
  start_eqd_reads();
  start_building();
  wait_ticks(env.tables.map_lead + 3);

  // Delay the burst of the map just built by one word
  late_frame = model.last_built_frame();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    env.onus.late_count[NOTICE_ONU+c] = 1;
    env.onus.late_words[NOTICE_ONU+c] = 1;
  end

  // Move the EqD in the map built at the tick of the late burst's frame
  wait_ticks(env.tables.map_lead - 1);
  update_frame = model.next_frame();
  check(update_frame == late_frame + env.tables.map_lead, $sformatf(
        "next build is frame %0d, %0d expected", update_frame, late_frame + env.tables.map_lead));
  pulse_word = absolute_word(late_frame, NOTICE_OFFSET + 1);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    onu = NOTICE_ONU + c;
    write_eqd(c, onu, model.eqd(c, onu) + 1);
    env.sinks[c].hold_last(update_frame, 0, pulse_word - lead, 0);
  end
  info($sformatf(
       "eqd_notice: map of frame %0d commits %0d words before the late delimiter of frame %0d",
       update_frame,
       lead,
       late_frame
       ));
  matches_before = model.notice_matches;

  // Expect the late match inside the notice words on every channel
  wait_ticks(2);
  check(model.notice_matches >= matches_before + NUM_CHANNELS, $sformatf(
        "%0d matches in the %0d words after an EqD commit, %0d expected",
        model.notice_matches - matches_before,
        EQD_NOTICE_WORDS,
        NUM_CHANNELS
        ));
  wait_ticks(env.tables.map_lead + 2);
  info($sformatf(
       "eqd_notice: %0d matches after an EqD commit, the receiver took %0d of them",
       model.notice_matches,
       model.notice_taken
       ));
  check(eqd_reads_between >= NUM_CHANNELS, $sformatf(
        "%0d EqD entries read between their map's commit and the next tick", eqd_reads_between));
  expect_outcomes(6 * NUM_CHANNELS);
  expect_strobes();
endtask

// Write one EqD update per channel for the next build
task automatic order_write_updates(int unsigned step);
  int unsigned onu;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    onu = ORDER_ONU + c;
    write_eqd(c, onu, (int'(model.eqd(c, onu)) + step) % (1 << EQD_W));
  end
endtask

// Give the map built at the next tick one EqD update per channel. When not zero, hold_cycles
// after the frame start is when every framer takes that map again after holding it from its
// header, and last_cycles when every framer takes the last beat of the map, or of its fallback.
task automatic order_phase(string label, int unsigned step, int unsigned hold_cycles, bit fallback,
                           int unsigned last_cycles);
  longint unsigned frame;
  wait_ticks(1);
  order_write_updates(step);
  wait_ticks(1);
  frame = model.last_built_frame();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (hold_cycles != 0) env.sinks[c].hold_map(frame, frame_start_cycle + hold_cycles);
    if (last_cycles != 0)
      env.sinks[c].hold_last(frame, fallback, 0, frame_start_cycle + last_cycles);
  end
  info($sformatf("event_order: %s of frame %0d", label, frame));
  wait_ticks(env.tables.map_lead + 2);
endtask

// EqD updates and map events of both channels in one core cycle: a commit, a fallback and a loss
// of the same frame on every channel. The host reads them in the model's order.
task automatic test_event_order();
  int unsigned host_from;
  int unsigned model_from;

  setup_basic();
  reg_write(REG_MAP_DEADLINE, 32'(ORDER_DEADLINE));
  for (int c = 0; c < NUM_CHANNELS; c++) add_random_onu(ORDER_ONU + c, 0, 2'(1 << c));
  start_host_drain();
  start_eqd_reads();
  start_building();
  wait_ticks(env.tables.map_lead + 2);

  // Leave out the first maps, whose several updates per channel the specification does not order
  host_drain_once();
  host_from  = host_events.size();
  model_from = model.events.size();
  order_phase("maps committed together", 100, 0, 0, ORDER_DEADLINE - 10_000);
  order_phase("fallbacks committed together", 200, ORDER_DEADLINE + 5_000, 1,
              ORDER_DEADLINE + 20_000);
  order_phase("frame lost", 300, FRAME_CORE_CYCLES + 8_000, 0, 0);
  wait_ticks(1);
  host_drain_once();

  check_event_order("event_order", {EVT_EQD_UPDATE, EVT_MAP_FALLBACK, EVT_MAP_LOST}, 1, host_from,
                    model_from);
  check(eqd_reads_between >= 3 * NUM_CHANNELS, $sformatf(
        "%0d EqD entries read between their map's commit and the next tick", eqd_reads_between));
  expect_outcomes(8 * NUM_CHANNELS, NUM_CHANNELS, NUM_CHANNELS);
  expect_strobes();
endtask
