// Idle-ONU poll test

// List the settled frames of a span in which a queue received dynamic words on any channel
function automatic void granted_frames(int unsigned queue, longint unsigned first,
                                       longint unsigned last, output longint unsigned frames[$]);
  frames = {};
  for (longint unsigned f = first; f <= last; f++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (queue_words(c, f, queue, 0) > 0) begin
        frames.push_back(f);
        break;
      end
    end
  end
endfunction

// An idle ONU with no periodic entry and no backlog is polled, reports, keeps its drift tracked
// and returns to service when traffic starts. Drift and poll interval are scaled to fit the run:
// the idle ONU drifts one word per 40 frames, 25 times the worst case of the requirements, and is
// polled every 4 frames with a filter count of 2, so a word crossing is measured, filtered and
// corrected within about 32 frames.
task automatic test_poll();
  localparam int unsigned POLL_INTERVAL = 4;
  localparam int unsigned POLL_WORDS = 24;
  localparam int unsigned IDLE_ONU = 9;
  localparam int unsigned IDLE_QUEUE = 36;
  localparam int IDLE_DRIFT = 25_000;
  localparam int unsigned CROSSING_FRAMES = 12;
  localparam int unsigned IDLE_FRAMES = 32;
  bit [1:0] channels;
  int unsigned eqd_start;
  longint unsigned first_build;
  longint unsigned last_idle;
  longint unsigned frames[$];
  longint unsigned largest_gap;
  bit corrected;
  bit served;
  bit [31:0] data;
  map_eqd_t record;

  setup_profiles();
  reg_write(REG_FILTER_COUNT, 32'd2);
  reg_write(REG_REPORT_POLL, {16'(POLL_WORDS), 8'd0, 8'(POLL_INTERVAL)});

  // Busy ONUs around the idle one
  for (int o = 0; o < 8; o++) begin
    channels = channels_of(o);
    add_random_onu(o, o % 4, channels);
    add_queue(4 * o, o, TIER_NON_ASSURED, policy_of(channels, 4 * o), 16, 0, 1200, 100, 600, 3000);
    add_queue(4 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels, 4 * o + 1), 8, 0, 1200, 0, 800,
              5000);
  end

  // Idle ONU whose fiber crosses a word boundary a few frames after the first polls
  channels = (NUM_CHANNELS == 1) ? 2'b01 : 2'b11;
  add_onu(IDLE_ONU, 0, channels, $urandom_range(40_000, 500),
          1_000_000 - IDLE_DRIFT * (env.tables.map_lead + CROSSING_FRAMES), IDLE_DRIFT);
  eqd_start = env.onus.eqd_initial[0][IDLE_ONU];
  add_queue(IDLE_QUEUE, IDLE_ONU, TIER_NON_ASSURED, policy_of(channels, IDLE_QUEUE), 16, 0, 1200, 0,
            200, 0);

  start_building();
  first_build_after_tick(first_build);
  wait_ticks(IDLE_FRAMES);

  info("poll: idle ONU polled at the interval");
  last_idle = latest_settled();
  granted_frames(IDLE_QUEUE, first_build, last_idle, frames);
  largest_gap = 0;
  if (frames.size() > 0) largest_gap = span_max(frames[0] - first_build + 1, last_idle - frames[$]);
  for (int i = 1; i < frames.size(); i++) begin
    largest_gap = span_max(largest_gap, frames[i] - frames[i-1]);
  end
  check(
      frames.size() >= (last_idle - first_build + 1) / POLL_INTERVAL && largest_gap <=
        POLL_INTERVAL,
      $sformatf(
      "idle queue %0d granted in %0d of frames %0d to %0d, largest gap %0d frames",
      IDLE_QUEUE,
      frames.size(),
      first_build,
      last_idle,
      largest_gap
      ));
  check(dynamic_so_far(IDLE_QUEUE) == frames.size() * POLL_WORDS, $sformatf(
        "idle queue %0d received %0d words in %0d polls of %0d words",
        IDLE_QUEUE,
        dynamic_so_far(
            IDLE_QUEUE
        ),
        frames.size(),
        POLL_WORDS
        ));

  // Read the frame of the stored report, the low 16 bits of a receiver frame
  reg_read(16'(TABLE_QUEUE_STATE + IDLE_QUEUE * 16 + 8), data);
  check(16'(current_frame - data[15:0]) <= POLL_INTERVAL + 2, $sformatf(
        "idle queue %0d last reported in frame %0d, now frame %0d",
        IDLE_QUEUE,
        data[15:0],
        current_frame
        ));

  info("poll: drift of the idle ONU tracked and corrected");
  corrected = 0;
  foreach (env.eqd_records[i]) begin
    record = map_eqd_t'(env.eqd_records[i]);
    if (record.onu == IDLE_ONU && record.eqd == eqd_start - 1) corrected = 1;
  end
  check(corrected, $sformatf(
        "idle onu %0d got an EqD update from %0d to %0d after crossing a word",
        IDLE_ONU,
        eqd_start,
        eqd_start - 1
        ));

  info("poll: traffic starts on the idle queue");
  env.onus.rate[IDLE_QUEUE] = 4000;
  wait_ticks(POLL_INTERVAL + env.tables.map_lead + 6);
  served = 0;
  for (longint unsigned f = last_idle + 1; f <= latest_settled(); f++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (queue_words(c, f, IDLE_QUEUE, 0) > POLL_WORDS) served = 1;
    end
  end
  check(served, $sformatf(
        "queue %0d granted more than its poll words after its traffic started", IDLE_QUEUE));
  expect_outcomes((IDLE_FRAMES + 8) * NUM_CHANNELS);
  expect_strobes();
endtask
