// Commits soon after power-up and after a word reset in service

localparam int unsigned POWERUP_ROUNDS = 2;
localparam int unsigned POWERUP_HOLD_CYCLES = 20;
localparam int unsigned POWERUP_WORD_DELAY_MIN = 6;
localparam int unsigned POWERUP_WORD_DELAY_MAX = 16;
localparam int unsigned POWERUP_RESET_WORD_MIN = 10_000;
localparam int unsigned POWERUP_RESET_WORD_MAX = 45_000;
localparam int unsigned POWERUP_COMMIT_FIRST = 10;
localparam int unsigned POWERUP_COMMIT_LAST = 1500;
localparam int unsigned POWERUP_RESTART_COMMIT_FIRST = 3;
localparam int unsigned POWERUP_RESTART_COMMIT_LAST = 1000;
localparam int unsigned POWERUP_RESET_WORDS_MIN = 3;
localparam int unsigned POWERUP_RESET_WORDS_MAX = 8;
localparam int unsigned POWERUP_RESET_WORD_AHEAD = 1000;
localparam int unsigned POWERUP_BUILD_WORD_MIN = 400;
localparam int unsigned POWERUP_BUILD_WORD_MAX = 2400;
localparam int unsigned POWERUP_SWAP_WORD_MIN = 600;
localparam int unsigned POWERUP_SWAP_WORD_MAX = 1400;
localparam int unsigned POWERUP_RESTART_WAIT = 200;
localparam int unsigned POWERUP_POLL_CYCLES = 32;
localparam int unsigned POWERUP_BUILD_TICKS = 2;

// Draw a word for a reset, ahead of the present word when the frame leaves room for it
function automatic int unsigned powerup_reset_word();
  int unsigned first;
  first = word_count + POWERUP_RESET_WORD_AHEAD;
  if (first < POWERUP_RESET_WORD_MIN || first > POWERUP_RESET_WORD_MAX) begin
    first = POWERUP_RESET_WORD_MIN;
  end
  return $urandom_range(POWERUP_RESET_WORD_MAX, first);
endfunction

// Drop both resets at a drawn word, well clear of the frame tick and of map emission, then
// release the core and, a few core cycles later, the word domain, so that the core starts the
// timeline. Returns the core cycle in which the word reset pin rose and the frame starts counted
// before it.
task automatic powerup_reset(string label, output longint unsigned release_cycle,
                             output int unsigned release_starts);
  int unsigned word;
  int unsigned delay;
  int unsigned restarts_before;

  word  = powerup_reset_word();
  delay = $urandom_range(POWERUP_WORD_DELAY_MAX, POWERUP_WORD_DELAY_MIN);
  wait_word(word);
  info($sformatf(
       "%s: power-up at word %0d of frame %0d, word reset released %0d core cycles after the core reset",
       label,
       word,
       current_frame,
       delay
       ));

  // Hold both domains in reset
  restarts_before = restarts_seen;
  @(negedge clk_core);
  #100;
  rst_core_n   = 0;
  rst_word_n   = 0;
  tick_pending = 0;

  // Restart the model's timeline at once. Waiting for the core's restart would miss the frame
  // start of frame 0 when the old timeline is still in frame 0.
  env.core_reset();
  env.word_restart(current_frame);
  wait_core(POWERUP_HOLD_CYCLES);

  // Release the core, then the word domain
  #100;
  rst_core_n = 1;
  wait_core(delay);
  @(negedge clk_word);
  #100;
  rst_word_n = 1;
  release_cycle = core_cycle;
  release_starts = frame_starts;

  // Expect the restart of the timeline that the late word reset starts
  for (int i = 0; i < POWERUP_RESTART_WAIT && restarts_seen == restarts_before; i++) begin
    @(negedge clk_core);
  end
  check(restarts_seen != restarts_before, $sformatf(
        "%s: the core restarts the timeline at power-up", label));
endtask

// Write 1 to COMMIT in a given core cycle, ignoring the tick guard, and tell the model once it has
// ticked for the first frame start of the timeline and every later one. The model ticks
// TICK_SETTLE cycles after a frame start, so a commit written in those cycles reaches it after
// that tick, as it reaches the core.
task automatic powerup_commit_at(string label, longint unsigned cycle, int unsigned release_starts,
                                 output int unsigned starts_at_commit);
  bit [1:0] response;
  int unsigned swaps_before;

  // Write on the bus alone
  while (core_cycle < cycle) @(negedge clk_core);
  u_host.delay_max  = 0;
  u_host.tick_guard = 0;
  starts_at_commit  = frame_starts;
  u_host.write_bus(REG_COMMIT, 32'h1, response);
  u_host.delay_max  = 3;
  u_host.tick_guard = 1;
  check(response == RESP_OKAY, $sformatf(
        "%s: COMMIT write answered with response %0d", label, response));

  // Tell the model after its tick
  while (frame_starts <= release_starts) @(negedge clk_core);
  wait_model_settled();
  swaps_before = model.commit_swaps;
  u_host.record_write(REG_COMMIT, 32'h1, response);
  follow_commit_swap(swaps_before);
  check(model.commit_status() == COMMIT_PENDING, $sformatf(
        "%s: the model passes the checks on these tables, status %0d", label, model.commit_status()
        ));
endtask

// Poll COMMIT_STATUS until it leaves COMMIT_PENDING. A check run takes less than one frame, and
// the run of a commit soon after a restart may wait for the restart's clear, which ends within the
// build budget of the restart. The first tick after both must settle the commit. Then compare the
// commit registers with the model.
task automatic powerup_settle(string label, longint unsigned commit_cycle,
                              longint unsigned release_cycle, int unsigned starts_at_commit,
                              output bit settled);
  bit [31:0] status;
  longint unsigned finish;
  bit expired;

  // Poll until the tick after the latest end of the checks has passed
  finish = span_max(commit_cycle, release_cycle + BUILD_BUDGET) + FRAME_CORE_CYCLES;
  forever begin
    expired = frame_start_cycle >= finish && core_cycle >= frame_start_cycle + TICK_SETTLE;
    reg_read(REG_COMMIT_STATUS, status);
    if (status[3:0] != COMMIT_PENDING || expired) break;
    wait_core(POWERUP_POLL_CYCLES);
  end
  settled = status[3:0] != COMMIT_PENDING;
  check(settled, $sformatf(
        "%s: COMMIT_STATUS still COMMIT_PENDING %0d core cycles and %0d ticks after the commit, past the tick of frame %0d by which the checks must have ended",
        label,
        core_cycle - commit_cycle,
        frame_starts - starts_at_commit,
        current_frame
        ));
  if (!settled) return;
  info($sformatf(
       "%s: COMMIT_STATUS %0d at the tick of frame %0d, %0d ticks and %0d core cycles after the commit",
       label,
       status[3:0],
       current_frame,
       frame_starts - starts_at_commit,
       core_cycle - commit_cycle
       ));
  check(frame_starts > starts_at_commit, $sformatf(
        "%s: COMMIT_STATUS left COMMIT_PENDING at a tick, not before one", label));
  wait_model_settled();
  check_commit_registers(label);
endtask

// Try a further commit and a write of the shadow service table after a commit that did not
// settle, and report what the block answers
task automatic powerup_refusals(string label);
  bit [127:0] bits;
  bit [  1:0] response;
  u_host.write(REG_COMMIT, 32'h1, response);
  check(response == RESP_OKAY, $sformatf(
        "%s: a further write of 1 to COMMIT answered with response %0d", label, response));
  bits = env.tables.service_shadow[0];
  u_host.write(TABLE_SERVICE, bits[31:0], response);
  check(response == RESP_OKAY, $sformatf(
        "%s: a write of the shadow service table answered with response %0d", label, response));
endtask

// Give a best-effort queue a new weight in the shadow bank
task automatic powerup_touch(int unsigned queue);
  service_entry_t entry;
  entry = env.tables.service_shadow[queue];
  entry.weight = 1 + (int'(entry.weight) + $urandom_range(30, 1)) % 64;
  write_service(queue, entry);
endtask

// Enable building and expect maps that match the model
task automatic powerup_build(string label);
  int unsigned normal_before;
  normal_before = env.measure.outcomes[COMMIT_NORMAL];
  set_enable(1);
  wait_ticks(POWERUP_BUILD_TICKS);
  check(
      env.measure.outcomes[COMMIT_NORMAL] >= normal_before + (POWERUP_BUILD_TICKS - 1) *
        NUM_CHANNELS,
      $sformatf(
      "%s: %0d maps compared with the model after building was enabled",
      label,
      env.measure.outcomes[COMMIT_NORMAL] - normal_before
      ));
endtask

// Power-up with empty tables and building disabled, then a commit at a drawn cycle
task automatic powerup_empty(int unsigned round);
  longint unsigned release_cycle;
  longint unsigned commit_cycle;
  int unsigned release_starts;
  int unsigned starts_at_commit;
  int unsigned restarts;
  int unsigned swaps;
  int unsigned model_restarts;
  int unsigned model_swaps;
  bit settled;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  string label;

  label = $sformatf("commit_powerup round %0d, empty tables", round);
  powerup_reset(label, release_cycle, release_starts);
  commit_cycle = release_cycle + $urandom_range(POWERUP_COMMIT_LAST, POWERUP_COMMIT_FIRST);
  info($sformatf("%s: commit %0d core cycles after the release", label, commit_cycle - release_cycle
       ));
  powerup_commit_at(label, commit_cycle, release_starts, starts_at_commit);
  powerup_settle(label, commit_cycle, release_cycle, starts_at_commit, settled);
  if (!settled) begin
    powerup_refusals(label);
    return;
  end

  // Expect the restart of the power-up and the swap among the events
  drain_events(types, ids);
  restarts = count_events(types, ids, EVT_TIMELINE_RESTART);
  swaps = count_events(types, ids, EVT_COMMIT_DONE);
  model_restarts = model.event_count(EVT_TIMELINE_RESTART);
  model_swaps = model.event_count(EVT_COMMIT_DONE);
  check(restarts == model_restarts && swaps == model_swaps, $sformatf(
        "%s: %0d EVT_TIMELINE_RESTART and %0d EVT_COMMIT_DONE, model %0d and %0d",
        label,
        restarts,
        swaps,
        model_restarts,
        model_swaps
        ));

  // Write the profile table and commit it
  setup_profiles();
  commit(COMMIT_OK, 1);
endtask

// Power-up, then the profile, ONU and periodic tables of the bench's population and a commit at
// a drawn cycle before 1,500 core cycles after the release. The service table waits for its
// clear after the core reset for longer than that, so its entries follow in a second commit,
// and maps are then built on the whole population. The tick guard is off for the writes, which
// go to shadow banks and the host EqD queue, whose use does not depend on the tick.
task automatic powerup_tables(int unsigned round);
  longint unsigned release_cycle;
  longint unsigned commit_cycle;
  longint unsigned first;
  int unsigned release_starts;
  int unsigned starts_at_commit;
  bit settled;
  string label;

  label = $sformatf("commit_powerup round %0d, population", round);
  powerup_reset(label, release_cycle, release_starts);

  // Write all but the service table at once, with the least map lead so bursts soon follow
  u_host.delay_max  = 0;
  u_host.tick_guard = 0;
  reg_write(REG_MAP_LEAD, 32'(MIN_LEAD));
  setup_basic(round == 0, 1, 0);
  u_host.delay_max = 3;
  u_host.tick_guard = 1;
  first = span_max(core_cycle, release_cycle + POWERUP_COMMIT_FIRST);
  commit_cycle =
      span_max(first, release_cycle + $urandom_range(POWERUP_COMMIT_LAST, POWERUP_COMMIT_FIRST));
  info($sformatf(
       "%s: tables written %0d core cycles after the release, commit at %0d",
       label,
       core_cycle - release_cycle,
       commit_cycle - release_cycle
       ));
  powerup_commit_at(label, commit_cycle, release_starts, starts_at_commit);
  powerup_settle(label, commit_cycle, release_cycle, starts_at_commit, settled);
  if (!settled) begin
    powerup_refusals(label);

    // Clear the hung commit with a core reset alone, which keeps the timeline, and build on the
    // whole population, so that the word reset in service still runs
    info($sformatf("%s: core reset alone, then the whole population committed", label));
    wait_word(POWERUP_RESET_WORD_MIN);
    reset_core();
    reg_write(REG_MAP_LEAD, 32'(MIN_LEAD));
    setup_basic(0);
    start_building();
    wait_ticks(POWERUP_BUILD_TICKS);
    return;
  end

  // Commit the service table and build
  setup_basic(0, 0, 1);
  commit(COMMIT_OK, 1);
  powerup_build(label);
endtask

// Word reset alone in service at a drawn word, and a commit a drawn number of core cycles after
// the release. Building stays enabled, so the commit is accepted and then swapped at a tick
// without a build. The reset comes late in a frame, in the build of a frame, or while the service
// bank is copied after a swap. A reset in the first 2,400 words of a frame cuts the build that
// its tick started, and one at word 400 or later leaves that tick to the model.
task automatic powerup_restart(int unsigned round);
  longint unsigned release_cycle;
  longint unsigned commit_cycle;
  int unsigned release_starts;
  int unsigned starts_at_commit;
  int unsigned word;
  int unsigned words;
  int unsigned offset;
  bit settled;
  string label;

  label = $sformatf("commit_powerup round %0d, word reset in service", round);
  powerup_touch(3);

  // Pick the word of the reset
  case ($urandom_range(
      2, 0
  ))
    0: word = powerup_reset_word();
    1: word = $urandom_range(POWERUP_BUILD_WORD_MAX, POWERUP_BUILD_WORD_MIN);
    default: begin
      info($sformatf("%s: swap at a tick without a build just before the reset", label));
      set_enable(0);
      commit(COMMIT_OK, 1);
      set_enable(1);
      word = $urandom_range(POWERUP_SWAP_WORD_MAX, POWERUP_SWAP_WORD_MIN);
    end
  endcase

  // Reset the word domain and commit after the release
  words  = $urandom_range(POWERUP_RESET_WORDS_MAX, POWERUP_RESET_WORDS_MIN);
  offset = $urandom_range(POWERUP_RESTART_COMMIT_LAST, POWERUP_RESTART_COMMIT_FIRST);
  wait_word(word);
  info($sformatf(
       "%s: word reset of %0d words at word %0d of frame %0d, commit %0d core cycles after the release",
       label,
       words,
       word,
       current_frame,
       offset
       ));
  fork
    restart_at(core_cycle, 0, words);
    begin
      while (rst_word_n !== 1'b0) @(negedge clk_core);
      while (rst_word_n !== 1'b1) @(negedge clk_core);
      release_cycle  = core_cycle;
      release_starts = frame_starts;
      commit_cycle   = release_cycle + offset;
      powerup_commit_at(label, commit_cycle, release_starts, starts_at_commit);
    end
  join
  u_host.tick_guard = 1;
  powerup_settle(label, commit_cycle, release_cycle, starts_at_commit, settled);
  if (!settled) begin
    powerup_refusals(label);
    return;
  end

  // Stop building for one tick, which swaps the accepted commit
  set_enable(0);
  wait_ticks(1);
  check(!model.commit_pending(), $sformatf("%s: the model swaps at the tick without a build", label
        ));
  check_commit_registers($sformatf("%s, swapped", label));

  // Commit a new weight
  powerup_touch(5);
  commit(COMMIT_OK, 1);
endtask

// Commits early after power-up, with empty tables and with the bench's population, and after a
// word reset in service. Each power-up releases the word reset a few core cycles after the core
// reset, so the core starts the timeline. Each commit must leave COMMIT_PENDING by the first tick
// after its checks can end, with the outcome of the model, and the block must then take a
// further commit and host writes to a shadowed table. +rounds sets the number of rounds.
task automatic test_commit_powerup();
  int unsigned rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = POWERUP_ROUNDS;
  for (int unsigned r = 0; r < rounds; r++) begin
    powerup_empty(r);
    powerup_tables(r);
    powerup_restart(r);
  end
  expect_outcomes(NUM_CHANNELS, 0, 0);
  expect_strobes();
endtask
