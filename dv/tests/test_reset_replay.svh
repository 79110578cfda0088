// Resets alone in the replay of a committed map

localparam int unsigned RESET_REPLAY_ROUNDS = 2;
localparam int unsigned RESET_REPLAY_CORE_CYCLES = 12;
localparam int unsigned RESET_REPLAY_WRITES_MAX = 4;

// Population of replay_restart on the fibers the ONUs already have, for the rounds after a core
// reset, whose word domain keeps the tracked residuals
task automatic reset_replay_setup(bit new_fibers);
  int unsigned onu;
  setup_basic(new_fibers);
  for (int k = 0; k < 8; k++) begin
    onu = 8 + k;
    add_random_onu(onu, k % 4, channels_of(onu), new_fibers);
    add_queue(REPLAY_LIMITED_QUEUE + k, onu, TIER_BEST_EFFORT, policy_of(
              channels_of(onu), REPLAY_LIMITED_QUEUE + k), 16, 0, REPLAY_LIMITED_BURST, 0,
              REPLAY_LIMITED_RATE, 0, 1);
  end
  reg_write(REG_MAP_DEADLINE, 32'(REPLAY_DEADLINE));
endtask

// Wait until channel 0 has taken the last beat of a frame's map and the replay has then written
// a number of expected arrivals into the clock-crossing FIFO. Handshakes are sampled at the
// falling edge, where they are stable.
task automatic reset_replay_writes(longint unsigned frame, int unsigned writes, string label);
  int unsigned seen;
  int unsigned cycles;
  seen   = 0;
  cycles = 0;
  while (!(env.sinks[0].frames.exists(
      frame
  ) && env.sinks[0].frames[frame].normal_complete) && cycles < FRAME_CORE_CYCLES) begin
    @(negedge clk_core);
    cycles++;
  end
  while (seen < writes && cycles < FRAME_CORE_CYCLES) begin
    @(negedge clk_core);
    cycles++;
    if (replay_write === 1'b1) seen++;
  end
  check(seen == writes, $sformatf(
        "%s: the replay of frame %0d wrote %0d of %0d expected arrivals", label, frame, seen, writes
        ));
endtask

// Reset the core alone after a few expected arrivals of the map just built have crossed, then
// present a write in the first cycle after the release. Each burst of that map fires all its
// strobes or none, and those in the receiver's table fire.
task automatic reset_replay_core(int unsigned round);
  longint unsigned frame;
  int unsigned writes;
  bit busy;
  string label;

  wait_ticks(1);
  frame = model.last_built_frame();
  writes = $urandom_range(RESET_REPLAY_WRITES_MAX, 1);
  label =
      $sformatf("reset_replay: core reset after %0d expected arrivals of frame %0d", writes, frame);
  info(label);
  reset_replay_writes(frame, writes, label);
  busy = replay_busy === 1'b1;
  check(busy, $sformatf("%s: the replay is busy at the reset", label));
  for (int c = 0; c < NUM_CHANNELS; c++) env.receivers[c].partial_maps[frame] = 1;

  u_host.delay_max  = 0;
  u_host.tick_guard = 0;
  reset_core(RESET_REPLAY_CORE_CYCLES);
  u_host.write_expect(REG_QUANTUM, 32'd100, RESP_OKAY);
  u_host.read_expect(REG_QUANTUM, 32'd100, 32'hFFFF);
  u_host.delay_max  = 3;
  u_host.tick_guard = 1;
  reg_write(REG_QUANTUM, 32'd64);

  // Configure and build again on the same fibers
  reset_replay_setup(0);
  start_building();
  wait_ticks(2);
endtask

// Reset the word domain alone after a few expected arrivals of the map just built have crossed,
// with a delimiter pulse in the first word after the release and a host read in the first core
// cycle after it. The pulse is an unexpected delimiter of the new timeline.
task automatic reset_replay_word(int unsigned round);
  longint unsigned frame;
  int unsigned writes;
  int unsigned words;
  int unsigned restarts_before;
  bit [31:0] unexpected_before;
  bit [31:0] unexpected_after;
  string label;

  read_unexpected(0, unexpected_before);
  wait_ticks(1);
  frame = model.last_built_frame();
  writes = $urandom_range(RESET_REPLAY_WRITES_MAX, 1);
  words = $urandom_range(40, 4);
  label = $sformatf(
      "reset_replay: word reset of %0d words after %0d expected arrivals of frame %0d",
      words,
      writes,
      frame
  );
  info(label);
  restarts_before = replay_restarts[0];
  reset_replay_writes(frame, writes, label);
  g_channel[0].u_phy.pulse_after_release = RESET_SYNC_CYCLES;
  fork
    restart_at(core_cycle, 0, words);
    begin
      while (rst_word_n !== 1'b0) @(negedge clk_core);
      while (rst_word_n !== 1'b1) @(negedge clk_core);
      u_host.delay_max = 0;
      u_host.read_expect(REG_ID, BLOCK_ID);
      u_host.delay_max = 3;
    end
  join
  u_host.tick_guard = 1;
  check(replay_restarts[0] > restarts_before, $sformatf(
        "%s: the restart finds the replay of channel 0 busy", label));

  wait_ticks(3);
  read_unexpected(0, unexpected_after);
  check(unexpected_after == unexpected_before + 1, $sformatf(
        "%s: unexpected delimiters went from %0d to %0d after a pulse right after the release",
        label,
        unexpected_before,
        unexpected_after
        ));
endtask

// Each reset alone while a committed map is replayed, core and word in turn, with an access in
// the first cycle after each reset ends. Every map is compared with the model and every strobe
// checked, the bursts of a replay that a core reset cut each whole or absent.
task automatic test_reset_replay();
  int unsigned kept;
  int unsigned dropped;
  bit [7:0] types[$];
  bit [15:0] ids[$];

  reset_replay_setup(1);
  start_building();
  wait_ticks(env.tables.map_lead + 3);
  frame_start_check = 1;
  for (int r = 0; r < RESET_REPLAY_ROUNDS; r++) begin
    reset_replay_core(r);
    reset_replay_word(r);
  end
  drain_events(types, ids);

  kept = 0;
  dropped = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    kept += env.receivers[c].optional_kept;
    dropped += env.receivers[c].optional_dropped;
  end
  info($sformatf(
       "reset_replay: the cut replays left %0d bursts with their strobes and %0d without",
       kept,
       dropped
       ));
  check(kept + dropped > 0, "reset_replay: bursts of cut replays judged");
  check(frame_start_resets == RESET_REPLAY_ROUNDS, $sformatf(
        "reset_replay: frame_start_o watched through %0d word resets", frame_start_resets));
  expect_outcomes(RESET_REPLAY_ROUNDS * 2 * NUM_CHANNELS, 0, 0);
  expect_strobes();
endtask
