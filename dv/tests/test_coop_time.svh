// Cooperative requests across time steps and word resets

// Compare the latched time snapshot registers with the reference time base
task automatic coop_check_snapshot_registers();
  bit [31:0] seconds_low;
  bit [31:0] seconds_high;
  bit [31:0] nanoseconds;
  bit [31:0] frame;
  u_du.wait_safe();
  reg_read(REG_TOD_SECONDS_LO, seconds_low);
  reg_read(REG_TOD_SECONDS_HI, seconds_high);
  reg_read(REG_TOD_NANOSECONDS, nanoseconds);
  reg_read(REG_TOD_FRAME, frame);
  check(
      {seconds_high[15:0], seconds_low} == 48'(u_du.snapshot_seconds_q) &&
          nanoseconds == {u_du.snapshot_valid_q, 1'b0, 30'(u_du.snapshot_nanoseconds_q)} &&
          frame == u_du.snapshot_frame_q,
      $sformatf(
      "time snapshot registers %0d s %0d ns (valid %0d) frame %0d, reference %0d s %0d ns frame %0d",
      {
        seconds_high[15:0], seconds_low
      },
      nanoseconds[29:0],
      nanoseconds[31],
      frame,
      u_du.snapshot_seconds_q,
      u_du.snapshot_nanoseconds_q,
      u_du.snapshot_frame_q
      ));
endtask

// Send a request whose last beat is taken in the core cycle after a time step is applied
task automatic coop_request_at_step(int signed step_ns, int unsigned queue);
  u_du.hold_last = 1;
  coop_post(queue, 100, longint'(BOOKING_HORIZON) * FRAME_NS);
  fork
    u_time.step(step_ns);
    begin
      @(u_du.time_changed);
      u_du.hold_last = 0;
    end
  join
  u_du.wait_all_verdicts();
  check(env.coop.rejected[REASON_TIME_STEPPED] > 0,
        "request during a time step rejected as stepped");
endtask

// Step the time of day while an admitted request's verdict waits on a stalled verdict port. The
// verdict beat is already on the port, so the step must leave it and its booking as the model
// gave them.
task automatic coop_step_while_waiting(int unsigned queue);
  int unsigned cycles;
  verdict_rec_t verdict;
  longint unsigned latency;
  info($sformatf("coop step: step while the verdict of a request of queue %0d waits", queue));
  u_du.wait_safe();
  u_du.ready_percent = 0;
  coop_post(queue, 100, longint'(BOOKING_HORIZON) * FRAME_NS);
  u_du.wait_sent();
  cycles = 0;
  while (m_verdict_tvalid !== 1'b1 && cycles < 200) begin
    @(negedge clk_core);
    cycles++;
  end
  check(m_verdict_tvalid === 1'b1, "verdict waits on the stalled verdict port");
  u_time.step(150_000);
  wait_core(64);
  u_du.ready_percent = 100;
  u_du.wait_verdict(verdict, latency);
  check(verdict.admit, $sformatf("request admitted across the step, verdict %016h", 64'(verdict)));
  u_du.wait_all_verdicts();
  u_du.wait_time_valid();
  coop_check_snapshot_registers();
endtask

// A time step during a request, then requests converted with the stepped time
task automatic test_coop_step();
  int unsigned queues[$];
  longint unsigned stepped_before;
  coop_setup_moderate(queues);
  start_building();
  coop_load_time();

  // Run the time base about 5 ppm fast, so conversions use the rate correction
  u_time.trim(50_000);
  wait_ticks(env.tables.map_lead + 2);
  coop_check_snapshot_registers();
  coop_random_requests(queues, 8, 20, 200);

  // Step forward by 400 us, then back by 250 us, each during a request
  stepped_before = env.coop.rejected[REASON_TIME_STEPPED];
  foreach (queues[k]) begin
    int signed step_ns;
    step_ns = (k % 2 == 0) ? 400_000 : -250_000;
    info($sformatf("coop step: step of %0d ns during a request of queue %0d", step_ns, queues[k]));
    u_du.wait_safe();
    coop_request_at_step(step_ns, queues[k]);

    // Requests after the snapshot landed are converted with the stepped time
    u_du.wait_time_valid();
    coop_check_snapshot_registers();
    coop_random_requests(queues, 8, 20, 200);
    wait_ticks(1);
  end
  check(env.coop.rejected[REASON_TIME_STEPPED] == stepped_before + queues.size(), $sformatf(
        "%0d requests rejected as time stepped, %0d expected",
        env.coop.rejected[REASON_TIME_STEPPED] - stepped_before,
        queues.size()
        ));
  coop_step_while_waiting(queues[0]);
  coop_drain();
  expect_strobes();
  coop_expect_targets(queues.size());
endtask

// Read the deadline misses of a queue from its statistics
task automatic coop_read_misses(int unsigned queue, output int unsigned misses);
  bit [31:0] data;
  reg_read(16'(TABLE_QUEUE_STATS + queue * 16), data);
  reg_read(16'(TABLE_QUEUE_STATS + queue * 16 + 12), data);
  misses = data[31:16];
endtask

// A word reset with bookings open: each booking is a miss, the timeline restarts, and requests
// see time invalid until the time of day is loaded again
task automatic test_coop_reset();
  int unsigned queues[$];
  bit [7:0] types[$];
  bit [15:0] ids[$];
  int unsigned misses;
  int unsigned open_before;
  verdict_rec_t verdict;
  longint unsigned latency;
  coop_setup_moderate(queues);
  start_building();
  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);
  drain_events(types, ids);

  // Book far ahead so every booking is still open at the reset
  u_du.wait_safe();
  for (int i = 0; i < 16; i++) begin
    coop_post(queues[i%4], 50 + $urandom_range(100, 0), longint'($urandom_range(
              17 * FRAME_NS, 12 * FRAME_NS)));
  end
  u_du.wait_all_verdicts();
  open_before = env.coop.open_bookings();
  check(open_before > 0, $sformatf("%0d bookings open before the word reset", open_before));

  info("coop reset: word reset with bookings open");
  wait_word(30_000);
  @(negedge clk_word);
  #100;
  rst_word_n   = 0;
  tick_pending = 0;
  env.word_restart(current_frame);
  repeat (300) @(negedge clk_word);
  #100;
  rst_word_n = 1;
  wait_core(400);

  // Requests before the time of day is loaded are refused as time invalid
  for (int i = 0; i < 3; i++) begin
    coop_post(queues[i], 10, longint'(8) * FRAME_NS);
    u_du.wait_all_verdicts();
    wait_core(5000);
  end
  check(env.coop.rejected[REASON_TIME_INVALID] >= 3, $sformatf(
        "%0d requests refused as time invalid after the word reset",
        env.coop.rejected[REASON_TIME_INVALID]
        ));

  // Each open booking counts as a deadline miss, with the restart event
  drain_events(types, ids);
  check(count_events(types, ids, EVT_TIMELINE_RESTART) == 1, $sformatf(
        "%0d timeline restart events", count_events(types, ids, EVT_TIMELINE_RESTART)));
  foreach (queues[k]) begin
    coop_read_misses(queues[k], misses);
    check(misses == model.queue_deadline_misses(queues[k]), $sformatf(
          "queue %0d counts %0d deadline misses, model %0d",
          queues[k],
          misses,
          model.queue_deadline_misses(
              queues[k]
          )
          ));
  end
  info($sformatf("coop reset: %0d requests were booked at the reset", env.coop.restart_dropped));

  // Bookings resume once the time of day is loaded again
  coop_load_time();
  wait_ticks(env.tables.map_lead + 2);
  coop_random_requests(queues, 12, 20, 300);
  coop_drain();
  coop_expect_targets(4);
endtask
