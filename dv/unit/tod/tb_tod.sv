// Time base unit test

`timescale 1ps / 1ps

module tb_tod;
  import elw_pkg::*;

  localparam time WORD_HALF = 1286ps;
  localparam time CORE_HIGH = 870ps;
  localparam time CORE_LOW = 869ps;
  localparam time CORE_PERIOD = CORE_HIGH + CORE_LOW;
  localparam int unsigned WORDS = WORDS_PER_FRAME;
  localparam logic [127:0] NS_UNIT = 128'd1 << 32;
  localparam logic [127:0] SECOND_UNITS = 128'd1_000_000_000 << 32;
  localparam longint SLEW_STEP = longint'(SLEW_STEP_FRAC);

  // ---------------------------------------------------------------------------
  // Clocks, resets and the device
  // ---------------------------------------------------------------------------

  logic clk_word = 1'b0;
  logic clk_core = 1'b0;
  logic rst_word_pin_n = 1'b1;
  logic rst_word_n;
  logic rst_core_n = 1'b1;

  always #(WORD_HALF) clk_word = !clk_word;

  // Release the word domain through the synchronizer, as the block does
  elw_reset_sync u_word_reset_sync (
      .clk_i (clk_word),
      .rst_ni(rst_word_pin_n),
      .rst_no(rst_word_n)
  );

  // Power-on reset edges, so the asynchronous resets act before the first clock
  initial begin
    #1;
    rst_word_pin_n = 1'b0;
    rst_core_n = 1'b0;
  end

  initial begin
    #(333ps);
    forever begin
      clk_core = 1'b1;
      #(CORE_HIGH);
      clk_core = 1'b0;
      #(CORE_LOW);
    end
  end

  logic pps = 1'b0;
  logic load_valid = 1'b0;
  logic [SEC_W-1:0] load_seconds = '0;
  logic [NS_W-1:0] load_nanoseconds = '0;
  logic step_valid = 1'b0;
  logic signed [31:0] step_ns = '0;
  logic slew_valid = 1'b0;
  logic signed [31:0] slew_ns = '0;
  logic trim_valid = 1'b0;
  logic signed [31:0] trim_value = '0;

  logic frame_start;
  frame_t word_frame;
  word_t word_count;
  logic frame_tick;
  frame_t tick_frame;
  snapshot_t snapshot;
  logic snapshot_update;
  logic step_pending;
  logic word_up;
  logic timeline_restart;
  logic timeline_live;
  event_t event_out;

  elw_tod dut (
      .clk_word_i            (clk_word),
      .rst_word_ni           (rst_word_n),
      .clk_core_i            (clk_core),
      .rst_core_ni           (rst_core_n),
      .pps_i                 (pps),
      .tod_load_valid_i      (load_valid),
      .tod_load_seconds_i    (load_seconds),
      .tod_load_nanoseconds_i(load_nanoseconds),
      .tod_step_valid_i      (step_valid),
      .tod_step_ns_i         (step_ns),
      .tod_slew_valid_i      (slew_valid),
      .tod_slew_ns_i         (slew_ns),
      .tod_trim_valid_i      (trim_valid),
      .tod_trim_i            (trim_value),
      .frame_start_o         (frame_start),
      .word_frame_o          (word_frame),
      .word_count_o          (word_count),
      .frame_tick_o          (frame_tick),
      .tick_frame_o          (tick_frame),
      .snapshot_o            (snapshot),
      .snapshot_update_o     (snapshot_update),
      .step_pending_o        (step_pending),
      .word_up_o             (word_up),
      .timeline_restart_o    (timeline_restart),
      .timeline_live_o       (timeline_live),
      .event_o               (event_out)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  int test_errors_start = 0;
  int test_checks_start = 0;
  string test_name = "";

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) $display("[%0t] ERROR %s: %s", $time, test_name, message);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    test_errors_start = errors;
    test_checks_start = checks;
    $display("[%0t] test %s: started", $time, name);
    $fflush();
  endtask

  task automatic end_test();
    int new_errors = errors - test_errors_start;
    int new_checks = checks - test_checks_start;
    if (new_errors == 0 && new_checks > 0) begin
      tests_passed++;
      $display("[%0t] test %s: passed, %0d checks", $time, test_name, new_checks);
    end else begin
      tests_failed++;
      $display("[%0t] test %s: FAILED, %0d errors in %0d checks", $time, test_name, new_errors,
               new_checks);
    end
    $fflush();
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of the word domain, written from the Time base section
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned frame;
    int unsigned word;
    logic [127:0] time_units;
    bit valid;
    byte unsigned steps;
    int trim;
    logic [SEC_W-1:0] capture_seconds;
    logic [NS_W-1:0] capture_nanoseconds;
    byte unsigned capture_count;
  } model_state_t;

  model_state_t history[longint];
  longint cycle = 0;
  model_state_t state;
  bit pending_load = 0;
  logic [SEC_W-1:0] pending_seconds;
  logic [NS_W-1:0] pending_nanoseconds;
  longint slew_remaining = 0;
  bit sample_1 = 0;
  bit sample_2 = 0;
  bit sample_3 = 0;
  int word_session = 0;

  // Snapshot triggers and applied requests seen by the model
  typedef struct {
    longint name;
    time at;
    int session;
  } trigger_t;

  trigger_t triggers[$];
  trigger_t outstanding[$];
  trigger_t expected_ticks[$];

  function automatic void split_time(logic [127:0] amount, output logic [SEC_W-1:0] seconds,
                                     output logic [NS_W-1:0] nanoseconds);
    logic [127:0] whole_ns = amount >> 32;
    nanoseconds = NS_W'(whole_ns % 128'd1_000_000_000);
    seconds = SEC_W'(whole_ns / 128'd1_000_000_000);
  endfunction

  function automatic void model_reset();
    state = '{default: 0};
    state.time_units = '0;
    state.capture_seconds = '0;
    state.capture_nanoseconds = '0;
    cycle = 0;
    pending_load = 0;
    slew_remaining = 0;
    sample_1 = 0;
    sample_2 = 0;
    sample_3 = 0;
    history.delete();
    history[0] = state;
  endfunction

  function automatic void note_trigger(longint name);
    trigger_t entry;
    entry.name = name;
    entry.at = $time;
    entry.session = word_session;
    triggers.push_back(entry);
  endfunction

  initial model_reset();

  always @(posedge clk_word) begin
    if (!rst_word_n) begin
      if (cycle != 0 || history.size() != 1) begin
        word_session++;
        expected_ticks.delete();
        outstanding.delete();
        triggers.delete();
      end
      model_reset();
    end else begin
      longint slew_now;
      bit sync_now;
      bit sync_before;
      bit edge_seen;
      bit applied;
      logic [127:0] next_time;
      model_state_t next;

      // Compare the counters of this word
      check(word_frame == frame_t'(state.frame) && word_count == word_t'(state.word), $sformatf(
            "counter %0d/%0d, model %0d/%0d", word_frame, word_count, state.frame, state.word));
      check(frame_start == (state.word == 0), "frame_start_o");
      if (state.word == 0) begin
        trigger_t tick;
        tick.name = state.frame;
        tick.at = $time;
        tick.session = word_session;
        expected_ticks.push_back(tick);
        if (cycle == 0) note_trigger(0);
      end

      // Advance one word
      slew_now = 0;
      if (slew_remaining >= SLEW_STEP) slew_now = SLEW_STEP;
      else if (slew_remaining <= -SLEW_STEP) slew_now = -SLEW_STEP;
      else slew_now = slew_remaining;

      sync_now = sample_2;
      sync_before = sample_3;
      edge_seen = sync_now && !sync_before;

      next = state;
      next_time = state.time_units + 128'(2) * NS_UNIT + 128'(WORD_INCREMENT_FRAC) +
          128'(signed'(state.trim)) + 128'(slew_now);
      if (step_valid) begin
        next_time  = next_time + 128'(signed'(step_ns)) * NS_UNIT;
        next.steps = state.steps + 1;
      end
      if (edge_seen) begin
        logic [SEC_W-1:0] seconds;
        logic [ NS_W-1:0] nanoseconds;
        split_time(state.time_units, seconds, nanoseconds);
        next.capture_seconds = seconds;
        next.capture_nanoseconds = nanoseconds;
        next.capture_count = state.capture_count + 1;
      end
      applied = step_valid || slew_valid;
      if (edge_seen && pending_load) begin
        next_time = 128'(pending_seconds) * SECOND_UNITS + 128'(pending_nanoseconds) * NS_UNIT;
        next.valid = 1'b1;
        pending_load = 0;
        applied = 1;
      end
      if (load_valid) begin
        pending_load = 1;
        pending_seconds = load_seconds;
        pending_nanoseconds = load_nanoseconds;
      end
      if (slew_valid) slew_remaining = longint'(slew_ns) * longint'(NS_UNIT);
      else slew_remaining = slew_remaining - slew_now;
      if (trim_valid) next.trim = trim_value;
      next.time_units = next_time;

      if (state.word == WORDS - 1) begin
        next.word  = 0;
        next.frame = state.frame + 1;
      end else begin
        next.word = state.word + 1;
      end

      if (applied) begin
        trigger_t request;
        request.name = cycle + 1;
        request.at = $time;
        request.session = word_session;
        outstanding.push_back(request);
      end
      if (applied || next.word == 0) note_trigger(cycle + 1);

      sample_3 = sample_2;
      sample_2 = sample_1;
      sample_1 = pps;
      state = next;
      cycle++;
      history[cycle] = state;
      if (history.exists(cycle - 200000)) history.delete(cycle - 200000);
    end
  end

  // ---------------------------------------------------------------------------
  // Word outputs in reset
  // ---------------------------------------------------------------------------

  // No frame start and counters at word 0 of frame 0 while the word domain is
  // in reset, including the two release cycles after the pin rises
  int reset_words_checked = 0;
  int release_words_checked = 0;

  always @(posedge clk_word) begin
    if (!rst_word_n && $time > 2 * WORD_HALF) begin
      reset_words_checked++;
      if (rst_word_pin_n) release_words_checked++;
      check(frame_start === 1'b0, $sformatf(
            "frame_start_o is %b in word reset, pin %b", frame_start, rst_word_pin_n));
      check(word_frame === '0 && word_count === '0, $sformatf(
            "counters %0d/%0d in word reset", word_frame, word_count));
    end
  end

  // ---------------------------------------------------------------------------
  // Core side checks
  // ---------------------------------------------------------------------------

  int core_cycles_up = 0;
  int word_stable_cycles = 0;
  logic word_reset_seen = 1'b0;
  time word_reset_asserted_at = 0;
  time word_released_at = 0;
  time core_released_at = 0;
  bit restart_expected = 0;
  time restart_expected_at = 0;
  int restarts_seen = 0;
  int restarts_expected_total = 0;
  int ticks_seen = 0;
  int snapshots_seen = 0;
  int step_events_seen = 0;
  longint last_landed_name = -1;
  int last_landed_session = -1;
  bit core_primed = 0;
  byte unsigned core_last_steps = 0;
  int core_frame = 0;
  time last_pending_activity = 0;
  event_t expected_events[$];

  always @(negedge rst_word_n) begin
    word_reset_asserted_at = $time;
  end

  always @(posedge rst_word_n) begin
    word_released_at = $time;
    if (rst_core_n && core_cycles_up > 4) begin
      restart_expected = 1;
      restart_expected_at = $time;
      restarts_expected_total++;
    end
  end

  time core_reset_asserted_at = 0;

  always @(posedge rst_core_n) core_released_at = $time;
  always @(negedge rst_core_n) core_reset_asserted_at = $time;

  // Snapshots latched around a core reset may be absorbed by the crossing
  function automatic bit near_core_reset(time at);
    return at + 60 * CORE_PERIOD > core_reset_asserted_at &&
        at < core_released_at + 40 * CORE_PERIOD && core_reset_asserted_at > 0;
  endfunction

  function automatic void check_snapshot(snapshot_t landed);
    longint name = longint'(landed.frame) * WORDS + longint'(landed.word);
    model_state_t expected;
    logic [SEC_W-1:0] seconds;
    logic [NS_W-1:0] nanoseconds;
    if (!history.exists(name)) begin
      check(0, $sformatf(
            "snapshot names word %0d of frame %0d, unknown to the model", landed.word, landed.frame
            ));
      return;
    end
    expected = history[name];
    split_time(expected.time_units, seconds, nanoseconds);
    check(landed.valid == expected.valid, $sformatf("snapshot %0d valid", name));
    check(landed.step_count == expected.steps, $sformatf(
          "snapshot %0d step count %0d, model %0d", name, landed.step_count, expected.steps));
    check(landed.trim == expected.trim, $sformatf("snapshot %0d trim", name));
    check(landed.pps_count == expected.capture_count, $sformatf(
          "snapshot %0d PPS count %0d, model %0d", name, landed.pps_count, expected.capture_count));
    if (expected.valid) begin
      check(landed.seconds == seconds && landed.nanoseconds == nanoseconds, $sformatf(
            "snapshot %0d time %0d.%09d, model %0d.%09d",
            name,
            landed.seconds,
            landed.nanoseconds,
            seconds,
            nanoseconds
            ));
    end
    if (expected.capture_count != 0) begin
      check(
          landed.pps_seconds == expected.capture_seconds &&
                landed.pps_nanoseconds == expected.capture_nanoseconds,
          $sformatf(
          "snapshot %0d PPS capture %0d.%09d, model %0d.%09d",
          name,
          landed.pps_seconds,
          landed.pps_nanoseconds,
          expected.capture_seconds,
          expected.capture_nanoseconds
          ));
    end
    check(name > last_landed_name || word_session != last_landed_session, $sformatf(
          "snapshot %0d landed after %0d", name, last_landed_name));
    last_landed_name = name;
    last_landed_session = word_session;
  endfunction

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      core_cycles_up = 0;
      core_primed = 0;
      core_last_steps = 0;
      core_frame = 0;
      expected_events.delete();
      last_pending_activity = $time;
      check(!frame_tick && !snapshot_update && !timeline_restart && !event_out.valid,
            "core outputs quiet in reset");
    end else begin
      bit old_timeline;
      core_cycles_up++;
      old_timeline = !rst_word_n || ($time - word_reset_asserted_at < 12 * CORE_PERIOD);

      // word_up_o follows the word reset within three core cycles
      if (rst_word_n != word_reset_seen) word_stable_cycles = 0;
      else word_stable_cycles++;
      word_reset_seen = rst_word_n;
      if (word_stable_cycles > 3 && core_cycles_up > 3) begin
        check(word_up == rst_word_n, "word_up_o follows the word domain");
      end

      // The timeline is live after its restart and until the next word reset
      if (timeline_live) begin
        check(!timeline_restart && !restart_expected, "timeline live before its restart");
      end
      if (word_stable_cycles > 5 && core_cycles_up > 5) begin
        check(timeline_live == (rst_word_n && !restart_expected), $sformatf(
              "timeline live %0d with the word domain up %0d", timeline_live, rst_word_n));
      end

      // One restart per word release under a running core
      if (timeline_restart) begin
        restarts_seen++;
        check(restart_expected && ($time - restart_expected_at) < 8 * CORE_PERIOD,
              "unexpected timeline restart");
        restart_expected = 0;
        expected_events.push_back('{valid: 1'b1, event_type: EVT_TIMELINE_RESTART, id: '0,
                                  frame: '0, data: '0});
      end
      if (restart_expected && ($time - restart_expected_at) > 8 * CORE_PERIOD) begin
        check(0, "timeline restart missing");
        restart_expected = 0;
      end

      // Events in order
      if (event_out.valid) begin
        if (expected_events.size() == 0) begin
          check(0, $sformatf("unexpected event %s id %0d", event_out.event_type.name(), event_out.id
                ));
        end else begin
          automatic event_t expected_event = expected_events.pop_front();
          check(event_out == expected_event, $sformatf(
                "event %s id %0d frame %0d, expected %s id %0d frame %0d",
                event_out.event_type.name(),
                event_out.id,
                event_out.frame,
                expected_event.event_type.name(),
                expected_event.id,
                expected_event.frame
                ));
          if (event_out.event_type == EVT_TIME_STEP) step_events_seen++;
        end
      end

      // Snapshots and the step count events they raise
      if (snapshot_update) begin
        snapshots_seen++;
        if (!old_timeline) check_snapshot(snapshot);
        if (core_primed && snapshot.step_count != core_last_steps) begin
          expected_events.push_back('{valid: 1'b1, event_type: EVT_TIME_STEP,
                                    id: EVENT_ID_W'(snapshot.step_count),
                                    frame: rframe_t'(core_frame), data: '0});
        end
        core_last_steps = snapshot.step_count;
        core_primed = 1;
        if (!old_timeline) begin
          automatic longint name = longint'(snapshot.frame) * WORDS + longint'(snapshot.word);
          while (outstanding.size() > 0 && outstanding[0].name <= name) begin
            void'(outstanding.pop_front());
          end
          while (triggers.size() > 0 && triggers[0].name <= name) begin
            automatic trigger_t trigger = triggers.pop_front();
            automatic bit isolated = 1;
            if (triggers.size() > 0 && triggers[0].name - trigger.name < 40) isolated = 0;
            if (isolated && !near_core_reset(trigger.at)) begin
              check(trigger.name == name, $sformatf(
                    "snapshot %0d skipped for %0d", trigger.name, name));
            end
          end
        end
        last_pending_activity = $time;
      end
      if (timeline_restart) begin
        core_frame = 0;
        core_last_steps = 0;
        core_primed = 1;
      end

      // Frame ticks in order, none lost once both domains are settled
      if (frame_tick) begin
        ticks_seen++;
        while (expected_ticks.size() > 0 && frame_t'(expected_ticks[0].name) != tick_frame &&
               ($time - expected_ticks[0].at) < 60 * CORE_PERIOD &&
               (expected_ticks[0].at < core_released_at + 40 * CORE_PERIOD)) begin
          void'(expected_ticks.pop_front());
        end
        if (expected_ticks.size() > 0 && frame_t'(expected_ticks[0].name) == tick_frame) begin
          if (!near_core_reset(expected_ticks[0].at)) begin
            check(($time - expected_ticks[0].at) < 40 * CORE_PERIOD, "tick latency");
          end
          void'(expected_ticks.pop_front());
        end else if (!old_timeline) begin
          check(0, $sformatf("frame tick %0d not expected", tick_frame));
        end
        core_frame = int'(tick_frame[RFRAME_W-1:0]);
      end
      if (expected_ticks.size() > 0 && ($time - expected_ticks[0].at) > 60 * CORE_PERIOD) begin
        check(expected_ticks[0].at < core_released_at + 40 * CORE_PERIOD || !rst_word_n, $sformatf(
              "frame tick %0d lost", expected_ticks[0].name));
        void'(expected_ticks.pop_front());
      end

      // step_pending_o from the request until its snapshot lands
      while (outstanding.size() > 0 && near_core_reset(
          outstanding[0].at
      )) begin
        void'(outstanding.pop_front());
        last_pending_activity = $time;
      end
      if (outstanding.size() > 0) begin
        last_pending_activity = $time;
        if (($time - outstanding[0].at) > 4 * CORE_PERIOD && core_cycles_up > 4 &&
            rst_word_n && ($time - core_released_at) > 4 * CORE_PERIOD) begin
          check(step_pending, $sformatf(
                "step_pending_o low before snapshot %0d landed", outstanding[0].name));
        end
        check(($time - outstanding[0].at) < 120 * CORE_PERIOD, "request snapshot never landed");
      end else if (($time - last_pending_activity) > 40 * CORE_PERIOD && core_cycles_up > 4) begin
        check(!step_pending, "step_pending_o stays high");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic words(int count);
    repeat (count) @(negedge clk_word);
  endtask

  task automatic idle_inputs();
    load_valid = 1'b0;
    step_valid = 1'b0;
    slew_valid = 1'b0;
    trim_valid = 1'b0;
  endtask

  task automatic request_step(int value);
    @(negedge clk_word);
    step_valid = 1'b1;
    step_ns = value;
    @(negedge clk_word);
    step_valid = 1'b0;
  endtask

  task automatic request_slew(int value);
    @(negedge clk_word);
    slew_valid = 1'b1;
    slew_ns = value;
    @(negedge clk_word);
    slew_valid = 1'b0;
  endtask

  task automatic request_trim(int value);
    @(negedge clk_word);
    trim_valid = 1'b1;
    trim_value = value;
    @(negedge clk_word);
    trim_valid = 1'b0;
  endtask

  task automatic request_load(logic [SEC_W-1:0] seconds, logic [NS_W-1:0] nanoseconds);
    @(negedge clk_word);
    load_valid = 1'b1;
    load_seconds = seconds;
    load_nanoseconds = nanoseconds;
    @(negedge clk_word);
    load_valid = 1'b0;
  endtask

  task automatic pulse_pps(int high_words);
    @(negedge clk_word);
    pps = 1'b1;
    words(high_words);
    pps = 1'b0;
  endtask

  // Run to the first word whose model nanoseconds reach a value, within a limit
  int double_carries = 0;

  task automatic wait_nanoseconds(input int target, input int limit, output bit reached);
    logic [SEC_W-1:0] seconds;
    logic [ NS_W-1:0] nanoseconds;
    reached = 0;
    repeat (limit) begin
      @(negedge clk_word);
      split_time(state.time_units, seconds, nanoseconds);
      if (state.valid && int'(nanoseconds) >= target) begin
        reached = 1;
        break;
      end
    end
  endtask

  // Run to a word position of the current frame
  task automatic run_to_word(int target);
    while (int'(word_count) != target) @(negedge clk_word);
  endtask

  // Random servo traffic with zero steps as extra observation points
  task automatic random_traffic(int total_words, bit with_load);
    int done = 0;
    while (done < total_words) begin
      int gap = 1 + ($urandom % 60);
      int pick = $urandom % 100;
      words(gap);
      done += gap;
      if (pick < 30) begin
        request_step(0);
      end else if (pick < 45) begin
        int value;
        case ($urandom % 5)
          0: value = 32'sh7FFF_FFFF;
          1: value = -32'sh8000_0000;
          2: value = int'($urandom % 2000) - 1000;
          3: value = int'($urandom % 2_000_000_000) - 1_000_000_000;
          default: value = int'($urandom);
        endcase
        request_step(value);
      end else if (pick < 55) begin
        request_slew(int'($urandom % 9) - 4);
      end else if (pick < 60) begin
        request_slew(int'($urandom));
      end else if (pick < 68) begin
        request_trim(int'($urandom));
      end else if (pick < 72) begin
        request_trim(int'($urandom % 4000) - 2000);
      end else if (pick < 85) begin
        pulse_pps(1 + ($urandom % 4));
      end else if (pick < 90 && with_load) begin
        request_load(48'd1_700_000_000 + 48'($urandom % 1000000), NS_W'($urandom % 1000000000));
      end else if (pick < 92) begin
        // Back-to-back requests exercise the newest-snapshot rule
        request_step(int'($urandom % 100));
        request_step(int'($urandom % 100));
        request_slew(1);
      end
    end
  endtask

  task automatic settle_and_check(int core_cycles);
    repeat (core_cycles) @(posedge clk_core);
  endtask

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    idle_inputs();

    // Core first, then the word domain
    begin_test("reset_release");
    #(20ns);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    repeat (20) @(negedge clk_core);
    @(negedge clk_word);
    rst_word_pin_n = 1'b1;
    words(200);
    check(restarts_seen == 1, "restart at the first word release");
    check(release_words_checked == 2, $sformatf(
          "%0d release cycles checked after the first release", release_words_checked));
    check(snapshots_seen >= 1, "frame 0 snapshot landed");
    check(ticks_seen == 1, "frame 0 tick");
    end_test();

    // Load at the next PPS edge after trim and a pending load
    begin_test("load_at_pps");
    request_trim(-1234567);
    words(10);
    request_load(48'd1_700_000_123, 30'd999_999_990);
    words(5);
    pulse_pps(3);
    words(100);
    request_step(0);
    words(100);
    // A load and a step in the cycle of the edge
    request_load(48'd1_700_000_200, 30'd5);
    @(negedge clk_word);
    pps = 1'b1;
    words(2);
    step_valid = 1'b1;
    step_ns = 32'sd12345;
    slew_valid = 1'b1;
    slew_ns = 32'sd3;
    words(1);
    step_valid = 1'b0;
    slew_valid = 1'b0;
    pps = 1'b0;
    words(200);
    check(history[cycle].valid, "time valid after load");
    end_test();

    // Steps and zero steps, in mid-frame and at the frame edge
    begin_test("step");
    for (int i = 0; i < 20; i++) begin
      words(50 + ($urandom % 200));
      request_step(int'($urandom % 2_000_000_000) - 1_000_000_000);
    end
    run_to_word(WORDS - 3);
    request_step(7);
    run_to_word(WORDS - 1);
    step_valid = 1'b1;
    step_ns = -32'sd8;
    @(negedge clk_word);
    step_valid = 1'b0;
    words(200);
    request_step(32'sh7FFF_FFFF);
    words(100);
    request_step(-32'sh8000_0000);
    words(100);

    // Steps whose nanoseconds wrap twice into the seconds
    for (int i = 0; i < 8; i++) begin
      bit reached;
      request_load(48'd1_700_000_300 + 48'(i), 30'd999_999_980 + 30'(i / 2));
      pulse_pps(1);
      wait_nanoseconds(999_999_999, 20, reached);
      if (reached) begin
        step_valid = 1'b1;
        step_ns = (i % 2 == 0) ? -32'sd1 : 32'sd999_999_999;
        @(negedge clk_word);
        step_valid = 1'b0;
        double_carries++;
      end
      words(50);
    end
    check(double_carries > 0, "no step wrapped twice");
    end_test();

    // Slew, both signs, with observation points
    begin_test("slew");
    request_slew(2);
    for (int i = 0; i < 60; i++) begin
      words(30 + ($urandom % 50));
      request_trim(int'($urandom % 1000) - 500);
    end
    request_slew(-3);
    for (int i = 0; i < 100; i++) begin
      words(40);
      pulse_pps(1);
    end
    request_slew(1);
    words(2000);
    request_step(0);
    words(100);
    end_test();

    // Random servo traffic across frame boundaries
    begin_test("random_traffic");
    random_traffic(3 * WORDS, 1);
    words(300);
    end_test();

    // Core reset alone
    begin_test("core_reset");
    words($urandom % 1000);
    @(negedge clk_core);
    rst_core_n = 1'b0;
    fork
      random_traffic(300, 1);
    join_none
    repeat (50) @(negedge clk_core);
    rst_core_n = 1'b1;
    wait fork;
    run_to_word(WORDS - 200);
    random_traffic(400, 1);
    words(500);
    check(restarts_seen == 1, "no restart from a core reset");
    end_test();

    // Word reset alone, in mid-traffic
    begin_test("word_reset");
    fork
      random_traffic(600, 1);
    join_none
    words(300);
    @(negedge clk_word);
    rst_word_pin_n = 1'b0;
    words(30);
    @(negedge clk_word);
    rst_word_pin_n = 1'b1;
    wait fork;
    words(500);
    check(restarts_seen == 2, "restart after the word reset");
    check(release_words_checked == 4, $sformatf(
          "%0d release cycles checked after the word reset", release_words_checked));
    check(!history[cycle].valid, "time invalid until loaded");
    request_load(48'd1_800_000_000, 30'd0);
    pulse_pps(2);
    random_traffic(WORDS + 1000, 1);
    words(300);
    end_test();

    // Both resets together, word released first
    begin_test("both_reset");
    @(negedge clk_word);
    rst_word_pin_n = 1'b0;
    rst_core_n = 1'b0;
    words(20);
    rst_word_pin_n = 1'b1;
    words(20);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    words(400);
    check(restarts_seen == 2, "no restart when the word domain is already up");
    check(release_words_checked == 6, $sformatf(
          "%0d release cycles checked after both resets", release_words_checked));
    request_load(48'd1_900_000_000, 30'd123);
    pulse_pps(1);
    random_traffic(WORDS / 2, 1);
    words(500);
    check(expected_events.size() == 0, "every event raised");
    end_test();

    $display("%0d snapshots, %0d ticks, %0d step events, %0d restarts, %0d checks", snapshots_seen,
             ticks_seen, step_events_seen, restarts_seen, checks);
    $display("%0d words checked in word reset, %0d of them release cycles", reset_words_checked,
             release_words_checked);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
