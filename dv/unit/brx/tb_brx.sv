// Burst receiver control unit test

`timescale 1ps / 1ps

module tb_brx;
  import elw_pkg::*;

  localparam time WORD_HALF = 1286ps;
  localparam longint WORDS = longint'(WORDS_PER_FRAME);
  localparam int LOCK_REACH = 300;
  localparam int EVENT_TIMEOUT = 3000;

  // Words from a record's acceptance to its late decision while no earlier
  // record waits in the table. A record is late when its earliest strobe or
  // window word lies closer than this.
  localparam int LATE_REACH = 8;

  // ---------------------------------------------------------------------------
  // Device and its drivers
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic core_up = 1'b0;
  frame_t word_frame = '0;
  word_t word_count = '0;
  logic expect_valid = 1'b0;
  logic expect_ready;
  expect_rec_t expect_data = '0;
  logic rx_event_valid;
  logic rx_event_ready = 1'b0;
  rx_event_t rx_event;
  logic phy_rx_reset;
  logic phy_agc_reset;
  logic phy_cdr_lock;
  logic phy_delimiter = 1'b0;

  always #(WORD_HALF) clk = !clk;

  // Power-on reset edge, so the asynchronous resets act before the first clock
  initial #1 rst_n = 1'b0;

  elw_brx dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_up_i       (core_up),
      .word_frame_i    (word_frame),
      .word_count_i    (word_count),
      .expect_valid_i  (expect_valid),
      .expect_ready_o  (expect_ready),
      .expect_i        (expect_data),
      .rx_event_valid_o(rx_event_valid),
      .rx_event_ready_i(rx_event_ready),
      .rx_event_o      (rx_event),
      .phy_rx_reset_o  (phy_rx_reset),
      .phy_agc_reset_o (phy_agc_reset),
      .phy_cdr_lock_o  (phy_cdr_lock),
      .phy_delimiter_i (phy_delimiter)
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
  // Timeline items
  // ---------------------------------------------------------------------------

  class item_c;
    int index;
    expect_kind_e kind;
    longint start;
    longint map_frame;
    int word;
    int onu;
    bit deactivated;
    int rx_offset;
    int agc_offset;
    int cdr_offset;
    int lead;
    int length;
    longint due;
    bit late;
    bit locked;
    int residual;
    longint arrival;
    bit matched;
    bit hit;
  endclass

  typedef struct {
    rx_event_t value;
    longint at;
    bit optional;
  } expected_event_t;

  // Session settings
  int lead_frames;
  int margin;
  int density;
  longint session_start;
  int item_count;

  // Generator state
  longint cursor;
  int true_residual[NUM_ONUS];
  int drift_direction[NUM_ONUS];
  int drifters[$];
  longint last_burst[NUM_ONUS];
  longint pulse_history[NUM_ONUS][$];
  int guard[NUM_PROFILES];
  int preamble[NUM_PROFILES];
  int delimiter[NUM_PROFILES];
  int rx_offset[NUM_PROFILES];
  int agc_offset[NUM_PROFILES];
  int cdr_offset[NUM_PROFILES];
  bit pulse_at[longint];
  item_c deliveries[$];

  // Model state
  longint now_abs = 0;
  int tracked[NUM_ONUS];
  int kept[NUM_ONUS];
  longint eqd_frame[NUM_ONUS];
  bit eqd_valid[NUM_ONUS];
  item_c pending[$];
  item_c active[$];
  int rx_expect[longint];
  int agc_expect[longint];
  int cdr_expect[longint];
  expected_event_t expected_events[$];
  int late_expected = 0;
  longint core_down_from = -1000000;
  longint core_down_until = -1000000;

  // Statistics
  int strobes_seen = 0;
  int events_seen = 0;
  int matches_seen = 0;
  int missing_seen = 0;
  int unexpected_seen = 0;
  int ranging_seen = 0;
  int silent_seen = 0;
  int late_total = 0;
  int cover_saturated = 0;
  int cover_kept = 0;
  int cover_after_eqd = 0;
  int cover_spanning = 0;
  int cover_deactivated = 0;
  int cover_late_window = 0;
  int peak_stored = 0;
  int cover_overlap = 0;
  int cover_pairs = 0;
  int cover_spanning_kept = 0;
  int cover_long_ranging = 0;
  int cover_long_silent = 0;
  int cover_long_windows = 0;
  int cover_before_long = 0;
  int cover_after_long = 0;
  int cover_armed_behind_long = 0;
  int cover_long_boundary = 0;
  int peak_slots_long = 0;
  int longest_ranging_word = 0;

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  bit small_bursts = 0;
  bit overlap_mode = 0;
  bit worst_packing = 0;
  int peak_slots = 0;
  int sweep_records = 0;
  int sweep_late = 0;

  // Quiet windows of a frame or more, by the frame they open in: their length,
  // the word they open at or after, and how many pulses they get (0 for silent)
  int long_length[longint];
  int long_offset[longint];
  int long_pulses[longint];
  longint silent_from[$];
  longint silent_to[$];
  int tight_after = 0;
  bit tight_profile = 0;
  longint last_burst_end = -1000000;

  // Keep stray delimiters a few words clear of every silent window
  function automatic bit in_silent(longint at);
    foreach (silent_from[k]) begin
      if (at >= silent_from[k] - 12 && at <= silent_to[k] + 12) return 1;
    end
    return 0;
  endfunction

  // Pulses inside a long window, at its ends, at frame edges inside it and at random
  function automatic void add_long_pulses(longint start, int length, int count);
    longint last = start + length - 1;
    longint boundary = (start / WORDS + 1) * WORDS;
    add_pulse(-1, start);
    add_pulse(-1, last);
    if (count > 2) add_pulse(-1, last - 1);
    while (boundary <= last && count > 3) begin
      add_pulse(-1, boundary);
      if (boundary - 1 > start) add_pulse(-1, boundary - 1);
      boundary += WORDS;
    end
    for (int k = 3; k < count; k++) add_pulse(-1, start + random_range(1, length - 2));
  endfunction

  function automatic void new_profiles();
    for (int p = 0; p < NUM_PROFILES; p++) begin
      int reach;
      guard[p] = small_bursts ? random_range(0, 6) : random_range(2, 40);
      preamble[p] = small_bursts ? random_range(0, 10) : random_range(2, 80);
      delimiter[p] = random_range(1, small_bursts ? 4 : 8);
      reach = guard[p] + preamble[p] + delimiter[p];
      if (reach > 255) reach = 255;
      rx_offset[p]  = random_range(0, reach);
      agc_offset[p] = random_range(0, reach);
      cdr_offset[p] = random_range(0, reach);
      if (overlap_mode || (tight_profile && p == 0)) begin
        guard[p] = 0;
        preamble[p] = 0;
        delimiter[p] = 1;
        rx_offset[p] = random_range(0, 1);
        agc_offset[p] = random_range(0, 1);
        cdr_offset[p] = random_range(0, 1);
      end
    end
  endfunction

  function automatic bit pulse_near(int onu, longint at, int reach);
    foreach (pulse_history[onu][k]) begin
      longint difference = pulse_history[onu][k] - at;
      if (difference < reach && difference > -reach) return 1;
    end
    return 0;
  endfunction

  function automatic void add_pulse(int onu, longint at);
    pulse_at[at] = 1'b1;
    if (onu >= 0) pulse_history[onu].push_back(at);
  endfunction

  // Pick an ONU whose previous burst lies well before this one
  function automatic int pick_onu(longint earliest);
    for (int attempt = 0; attempt < 40; attempt++) begin
      int onu = int'($urandom % NUM_ONUS);
      if (attempt < 2 && drifters.size() > 0 && $urandom % 100 < 25) begin
        onu = drifters[$urandom%drifters.size()];
      end
      if (last_burst[onu] + 48 < earliest) return onu;
    end
    return -1;
  endfunction

  // Take the strobe offsets of a burst from its profile, the largest as its lead
  function automatic void set_offsets(item_c entry, int profile);
    entry.rx_offset = rx_offset[profile];
    entry.agc_offset = agc_offset[profile];
    entry.cdr_offset = cdr_offset[profile];
    entry.lead = entry.rx_offset;
    if (entry.agc_offset > entry.lead) entry.lead = entry.agc_offset;
    if (entry.cdr_offset > entry.lead) entry.lead = entry.cdr_offset;
  endfunction

  // Lay out the map of frame T after everything placed so far
  // ONU of a burst that starts in the next frame, and of a burst whose
  // residual a following burst of the same ONU will have to pick up after arming
  int spanning_onu = -1;
  int pair_onu = -1;
  longint pair_pulse;

  task automatic generate_map(longint frame, bit late_map, longint late_at, int eqd_count);
    longint frame_start = frame * WORDS;
    longint frame_end = frame_start + WORDS;
    longint due = (frame - lead_frames) * WORDS + 1;
    int records = 0;
    bit force_window = late_map;
    if (due < session_start + 2) due = session_start + 2;
    if (late_map) due = late_at;

    // EqD notices first, for ONUs with no pulse near their delivery. The first
    // goes to the ONU whose burst of the previous map runs into this frame.
    for (int k = 0; k < eqd_count; k++) begin
      for (int attempt = 0; attempt < 40; attempt++) begin
        int onu = (k == 0 && attempt == 0 && spanning_onu >= 0) ? spanning_onu :
            int'($urandom % NUM_ONUS);
        if (!pulse_near(onu, due, 200)) begin
          item_c eqd = new();
          eqd.index = item_count++;
          eqd.kind = EXPECT_EQD;
          eqd.map_frame = frame;
          eqd.onu = onu;
          eqd.due = due;
          deliveries.push_back(eqd);
          true_residual[onu] = random_range(-1, 1);
          records++;
          break;
        end
      end
    end

    spanning_onu = -1;
    while (records < MAX_GRANTS) begin
      int profile = (tight_after > 0) ? 0 : int'($urandom % NUM_PROFILES);
      int pre = margin + guard[profile] + preamble[profile] + delimiter[profile];
      int gap = ($urandom % 100 < 35) ? 0 : random_range(0, density);
      item_c entry = new();
      bit long_due = 0;
      bit packed_burst = 0;
      if (long_length.exists(frame) && cursor + margin < frame_end) begin
        long_due = cursor + margin >= frame_start + long_offset[frame];
      end
      if (overlap_mode) gap = (records % 2 == 0) ? density : 0;
      entry.index = item_count;
      entry.map_frame = frame;
      entry.deactivated = ($urandom % 100) < 5;
      entry.due = due;
      if (long_due) begin
        // Long window right after the last burst, and bursts right after it
        entry.kind = EXPECT_WINDOW;
        entry.length = long_length[frame];
        entry.onu = int'($urandom % NUM_ONUS);
        entry.start = cursor + margin;
        if (long_pulses[frame] == 0) begin
          entry.start += 20;
          silent_from.push_back(entry.start);
          silent_to.push_back(entry.start + entry.length - 1);
        end else begin
          add_long_pulses(entry.start, entry.length, long_pulses[frame]);
          tight_after = worst_packing ? 40 : 4;
          if (entry.start - last_burst_end < 40) cover_before_long++;
        end
        long_length.delete(frame);
        cover_long_windows++;
        cursor = entry.start + entry.length + margin + ((long_pulses[frame] == 0) ? 20 : 0);
      end else if (force_window || (!overlap_mode && $urandom % 100 < (small_bursts ? 1 : 5))) begin
        // Quiet window with or without answers, one early in a late map
        force_window = 0;
        entry.kind   = EXPECT_WINDOW;
        entry.start  = cursor + margin + gap;
        if (entry.start < frame_start) entry.start = frame_start + gap;
        entry.length = random_range(20, 3000);
        entry.onu = ($urandom % 4 == 0) ? 0 : int'($urandom % NUM_ONUS);
        if (late_map && entry.start - 10 >= late_at - 100 && entry.start - 10 < late_at + 700) begin
          entry.start = late_at + 710;
        end
        if (entry.start >= frame_end) break;
        if ($urandom % 2 == 0) add_pulse(-1, entry.start + random_range(0, entry.length - 1));
        case ($urandom % 8)
          0: add_pulse(-1, entry.start - 1);
          1: add_pulse(-1, entry.start);
          2: add_pulse(-1, entry.start + entry.length - 1);
          3: add_pulse(-1, entry.start + entry.length);
          default: ;
        endcase
        if ($urandom % 4 == 0) add_pulse(-1, entry.start + random_range(0, entry.length - 1));
        cursor = entry.start + entry.length + margin;
      end else begin
        int onu;
        int payload;
        int choice = int'($urandom % 100);
        entry.kind   = EXPECT_BURST;
        packed_burst = tight_after > 0;
        if (packed_burst) begin
          gap = 0;
          tight_after--;
          if (tight_after == 3) cover_after_long++;
        end
        set_offsets(entry, profile);
        entry.start = cursor + pre + gap;
        if (entry.start < frame_start + pre) entry.start = frame_start + pre + gap;
        if (late_map && entry.start - entry.lead - 10 >= late_at - 100 &&
            entry.start - entry.lead - 10 < late_at + 700) begin
          entry.start = late_at + 710 + entry.lead;
        end
        // The last burst may start in the next frame
        if (entry.start >= frame_end) begin
          if (records == 0 || $urandom % 100 < 60 || entry.start >= frame_end + 8000) break;
        end
        onu = pick_onu(entry.start - entry.lead);
        if (pair_onu >= 0) begin
          longint gap_to_strobe = entry.start + true_residual[pair_onu] - entry.lead - pair_pulse;
          if (gap_to_strobe >= 8 && gap_to_strobe <= 18) begin
            onu = pair_onu;
            cover_pairs++;
          end
          pair_onu = -1;
        end
        if (onu < 0) begin
          cursor = cursor + 100;
          continue;
        end
        entry.onu = onu;
        last_burst[onu] = entry.start;
        if (worst_packing && packed_burst) payload = 1;
        else if (overlap_mode || packed_burst) payload = random_range(1, 2);
        else if (small_bursts) payload = random_range(1, 20);
        else if (choice < 10) payload = random_range(1, 3);
        else if (choice < 80) payload = random_range(4, 300);
        else payload = random_range(300, 3000);
        cursor = entry.start + payload + margin;
        last_burst_end = cursor;

        // Drift of the ONU and the pulse the PHY will raise. A pair start
        // moves its ONU by one word and keeps its pulse exact.
        if (small_bursts && $urandom % 100 < 15) begin
          true_residual[onu] += ($urandom % 2) ? 1 : -1;
          pair_onu = onu;
          pair_pulse = entry.start + true_residual[onu];
          choice = 0;
        end else if (drift_direction[onu] != 0) begin
          if ($urandom % 100 < 60) true_residual[onu] += drift_direction[onu];
        end else if ($urandom % 100 < 4) begin
          true_residual[onu] += ($urandom % 2) ? 1 : -1;
        end
        if (true_residual[onu] > 10) true_residual[onu] = 10;
        if (true_residual[onu] < -10) true_residual[onu] = -10;
        if (pair_onu != onu) choice = int'($urandom % 100);
        if (overlap_mode && choice < 60) choice = 80 + int'($urandom % 6);
        if (choice < 80) begin
          add_pulse(onu, entry.start + true_residual[onu]);
        end else if (choice < 86) begin
          // At the edge of the window, where the next burst's window may start
          add_pulse(onu, entry.start + true_residual[onu] + (($urandom % 2) ? 2 : -2));
        end else if (choice < 94) begin
          add_pulse(onu, entry.start + true_residual[onu] + (($urandom % 2) ? 4 : -4));
        end
      end
      entry.word = int'(entry.start - frame_start);
      item_count++;
      deliveries.push_back(entry);
      records++;
      if (entry.kind == EXPECT_BURST && entry.start >= frame_end) begin
        spanning_onu = entry.onu;
        break;
      end
    end

    // A few stray delimiters
    for (int k = 0; k < 6; k++) begin
      longint stray = frame_start + random_range(0, int'(WORDS) - 1);
      if (!in_silent(stray)) add_pulse(-1, stray);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model, written from Expected arrivals and strobes
  // ---------------------------------------------------------------------------

  function automatic int residual_for(item_c entry);
    if (eqd_valid[entry.onu] && entry.map_frame < eqd_frame[entry.onu]) return kept[entry.onu];
    return tracked[entry.onu];
  endfunction

  function automatic void expect_event(rx_kind_e kind, item_c entry, longint position, int word,
                                       int residual);
    expected_event_t expected;
    expected.value = '0;
    expected.value.kind = kind;
    if (entry != null) begin
      expected.value.deactivated = entry.deactivated;
      expected.value.onu = onu_t'(entry.onu);
      expected.value.frame = rframe_t'(entry.map_frame);
    end else begin
      expected.value.frame = rframe_t'(position / WORDS);
    end
    // Only a ranging result uses the upper bits of the word field
    expected.value.word = (kind == RX_RANGING) ? WINDOW_LEN_W'(word) : WINDOW_LEN_W'(word_t'(word));
    expected.value.residual = RESIDUAL_W'(residual);
    expected.at = now_abs;
    expected.optional = now_abs >= core_down_from - 60 && now_abs <= core_down_until + 10;
    expected_events.push_back(expected);
  endfunction

  function automatic void model_reset();
    for (int onu = 0; onu < NUM_ONUS; onu++) begin
      tracked[onu] = 0;
      kept[onu] = 0;
      eqd_valid[onu] = 0;
      eqd_frame[onu] = 0;
    end
    pending.delete();
    active.delete();
    rx_expect.delete();
    agc_expect.delete();
    cdr_expect.delete();
    late_expected = 0;
  endfunction

  // Take a record the device has accepted
  function automatic void model_accept(item_c entry);
    if (entry.kind == EXPECT_EQD) begin
      kept[entry.onu] = tracked[entry.onu];
      tracked[entry.onu] = 0;
      eqd_frame[entry.onu] = entry.map_frame;
      eqd_valid[entry.onu] = 1;
      return;
    end
    if (entry.kind == EXPECT_WINDOW) begin
      entry.late = entry.start < now_abs + LATE_REACH;
    end else begin
      entry.late = entry.start + residual_for(entry) - entry.lead - 2 < now_abs + LATE_REACH;
    end
    if (entry.late) begin
      late_expected++;
      late_total++;
      if (entry.kind == EXPECT_WINDOW) cover_late_window++;
    end else begin
      pending.push_back(entry);
    end
  endfunction

  // Fix the residual of bursts reaching the word before their first strobe
  function automatic void model_lock();
    int k = 0;
    while (k < pending.size() && pending[k].start - LOCK_REACH <= now_abs) begin
      item_c entry = pending[k];
      bit lock = 0;
      if (entry.kind == EXPECT_WINDOW) begin
        lock = 1;
        if (entry.length >= int'(WORDS)) begin
          long_from  = entry.start;
          long_until = entry.start + entry.length - 1;
        end
      end else begin
        int residual = residual_for(entry);
        longint arrival = entry.start + residual;
        if (now_abs >= arrival - entry.lead - 1 || now_abs >= arrival - 2) begin
          lock = 1;
          entry.residual = residual;
          entry.arrival = arrival;
          if (eqd_valid[entry.onu]) begin
            if (entry.map_frame < eqd_frame[entry.onu]) begin
              if (kept[entry.onu] != tracked[entry.onu]) cover_kept++;
              if (entry.word >= int'(WORDS)) cover_spanning_kept++;
            end else begin
              cover_after_eqd++;
            end
          end
          if (entry.word >= int'(WORDS)) cover_spanning++;
          rx_expect[arrival-entry.rx_offset] += 1;
          agc_expect[arrival-entry.agc_offset] += 1;
          cdr_expect[arrival-entry.cdr_offset] += 1;
        end
      end
      if (lock) begin
        entry.locked = 1;
        active.push_back(entry);
        pending.delete(k);
      end else begin
        k++;
      end
    end
  endfunction

  function automatic longint window_open(item_c entry);
    return (entry.kind == EXPECT_WINDOW) ? entry.start : entry.arrival - 2;
  endfunction

  function automatic longint window_close(item_c entry);
    return (entry.kind == EXPECT_WINDOW) ? entry.start + entry.length - 1 : entry.arrival + 2;
  endfunction

  // Give a delimiter to the oldest window that holds it
  function automatic void model_pulse();
    int chosen = -1;
    int holders = 0;
    foreach (active[k]) begin
      item_c entry = active[k];
      if (entry.kind == EXPECT_BURST && entry.matched) continue;
      if (now_abs < window_open(entry) || now_abs > window_close(entry)) continue;
      holders++;
      if (chosen < 0 || entry.index < active[chosen].index) chosen = k;
    end
    if (holders > 1) cover_overlap++;
    if (chosen < 0) begin
      expect_event(RX_UNEXPECTED, null, now_abs, int'(now_abs % WORDS), 0);
    end else if (active[chosen].kind == EXPECT_WINDOW) begin
      item_c entry = active[chosen];
      entry.hit = 1;
      expect_event(RX_RANGING, entry, now_abs, int'(now_abs - entry.start), 0);
      if (entry.length >= int'(WORDS)) begin
        cover_long_ranging++;
        if (now_abs % WORDS == 0 && now_abs > entry.start) cover_long_boundary++;
        if (int'(now_abs - entry.start) > longest_ranging_word) begin
          longest_ranging_word = int'(now_abs - entry.start);
        end
      end
    end else begin
      item_c entry = active[chosen];
      int measured = int'(now_abs - entry.start);
      int saturated = measured > 7 ? 7 : (measured < -8 ? -8 : measured);
      entry.matched = 1;
      if (measured != saturated) cover_saturated++;
      expect_event(RX_MATCH, entry, now_abs, entry.word + measured, saturated);
      if (!(eqd_valid[entry.onu] && entry.map_frame < eqd_frame[entry.onu])) begin
        tracked[entry.onu] = saturated;
      end
    end
  endfunction

  // Close windows that have ended
  function automatic void model_close();
    int k = 0;
    while (k < active.size()) begin
      item_c entry = active[k];
      if (now_abs > window_close(entry) || (entry.kind == EXPECT_BURST && entry.matched)) begin
        if (entry.kind == EXPECT_BURST && !entry.matched) begin
          expect_event(RX_MISSING, entry, now_abs, entry.word + entry.residual, 0);
        end else if (entry.kind == EXPECT_WINDOW && !entry.hit) begin
          expect_event(RX_SILENT_WINDOW, entry, now_abs, entry.word, 0);
          if (entry.length >= int'(WORDS)) cover_long_silent++;
        end
        active.delete(k);
      end else begin
        k++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle by cycle driver and checker
  // ---------------------------------------------------------------------------

  bit running = 0;
  longint reset_frame = 0;
  longint long_from = -1;
  longint long_until = -2;

  function automatic void check_events_due();
    int k = 0;
    while (k < expected_events.size()) begin
      if (now_abs - expected_events[k].at > EVENT_TIMEOUT) begin
        if (!expected_events[k].optional) begin
          check(0, $sformatf(
                "missing %s onu %0d frame %0d word %0d",
                expected_events[k].value.kind.name(),
                expected_events[k].value.onu,
                expected_events[k].value.frame,
                expected_events[k].value.word
                ));
        end
        expected_events.delete(k);
      end else begin
        k++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      word_frame <= frame_t'(reset_frame);
      word_count <= '0;
      now_abs <= reset_frame * WORDS;
      expect_valid <= 1'b0;
      phy_delimiter <= 1'b0;
      if ($time > 10 * WORD_HALF) begin
        check(!phy_rx_reset && !phy_agc_reset && !phy_cdr_lock || rst_n, "strobes low in reset");
        check(!rx_event_valid && !expect_ready || rst_n,
              "result valid and record ready low in reset");
      end
    end else begin
      bit strobe_expected;

      // Strobes of this word
      strobe_expected = rx_expect.exists(now_abs);
      check(phy_rx_reset == strobe_expected, $sformatf(
            "rx reset at %0d/%0d is %0b", word_frame, word_count, phy_rx_reset));
      if (strobe_expected) rx_expect.delete(now_abs);
      strobe_expected = agc_expect.exists(now_abs);
      check(phy_agc_reset == strobe_expected, $sformatf(
            "AGC reset at %0d/%0d is %0b", word_frame, word_count, phy_agc_reset));
      if (strobe_expected) agc_expect.delete(now_abs);
      strobe_expected = cdr_expect.exists(now_abs);
      check(phy_cdr_lock == strobe_expected, $sformatf(
            "CDR lock at %0d/%0d is %0b", word_frame, word_count, phy_cdr_lock));
      if (strobe_expected) cdr_expect.delete(now_abs);
      strobes_seen += int'(phy_rx_reset) + int'(phy_agc_reset) + int'(phy_cdr_lock);

      // Records accepted in this word
      if (expect_valid && expect_ready) begin
        model_accept(deliveries.pop_front());
      end

      // Windows that open in this word, its delimiter, then windows that end
      model_lock();
      if (phy_delimiter) model_pulse();
      model_close();

      // Results from the device
      if (rx_event_valid && rx_event_ready) begin
        automatic int found = -1;
        events_seen++;
        foreach (expected_events[k]) begin
          if (expected_events[k].value == rx_event) begin
            found = k;
            break;
          end
        end
        check(found >= 0, $sformatf(
              "unexpected result %s onu %0d frame %0d word %0d res %0d",
              rx_event.kind.name(),
              rx_event.onu,
              rx_event.frame,
              rx_event.word,
              int'(rx_event.residual)
              ));
        if (found >= 0) expected_events.delete(found);
        if (rx_event.deactivated) cover_deactivated++;
        case (rx_event.kind)
          RX_MATCH: matches_seen++;
          RX_MISSING: missing_seen++;
          RX_UNEXPECTED: unexpected_seen++;
          RX_RANGING: ranging_seen++;
          default: silent_seen++;
        endcase
      end
      check(!rx_event_valid || core_up || now_abs - core_down_from < 3, "result while core down");
      if (now_abs % 64 == 0) check_events_due();
      if (int'(dut.u_table.stored_q) > peak_stored) peak_stored = int'(dut.u_table.stored_q);
      if (int'(dut.u_slots.slots_used_q) > peak_slots) peak_slots = int'(dut.u_slots.slots_used_q);

      // Records armed while a long window is open
      if (now_abs >= long_from && now_abs <= long_until) begin
        if (dut.u_arm.arm_write_o) cover_armed_behind_long++;
        if (int'(dut.u_slots.slots_used_q) > peak_slots_long) begin
          peak_slots_long = int'(dut.u_slots.slots_used_q);
        end
      end

      // Drive the next word
      if (word_count == word_t'(WORDS - 1)) begin
        word_count <= '0;
        word_frame <= word_frame + 1'b1;
      end else begin
        word_count <= word_count + 1'b1;
      end
      now_abs <= now_abs + 1;
      phy_delimiter <= pulse_at.exists(now_abs + 1);
      if (pulse_at.exists(now_abs - 10)) pulse_at.delete(now_abs - 10);
      if (deliveries.size() > 0 && deliveries[0].due <= now_abs + 1) begin
        automatic item_c next = deliveries[0];
        automatic expect_rec_t record;
        record = '0;
        record.kind = next.kind;
        record.deactivated = next.deactivated;
        record.onu = onu_t'(next.onu);
        record.frame = rframe_t'(next.map_frame);
        record.word = word_t'(next.word);
        record.length = window_len_t'(next.length);
        record.rx_reset_offset = 8'(next.rx_offset);
        record.agc_reset_offset = 8'(next.agc_offset);
        record.cdr_lock_offset = 8'(next.cdr_offset);
        expect_valid <= 1'b1;
        expect_data  <= record;
      end else begin
        expect_valid <= 1'b0;
      end
    end
    rx_event_ready <= ($urandom % 100) < 80;
  end

  // ---------------------------------------------------------------------------
  // Sessions
  // ---------------------------------------------------------------------------

  task automatic wait_until(longint position);
    while (now_abs < position) @(posedge clk);
  endtask

  // Long windows of each session as frame, length, pulses (0 for silent) and
  // the earliest word to open at. A map of 512 small bursts ends near word 15000.
  localparam int LONG_PLANS = 4;
  localparam int LONG_PLAN[3][LONG_PLANS][4] = '{
      '{
          '{1, 48600, 8, 20000},
          '{3, 97200, 0, 5000},
          '{6, 291600, 16, 20000},
          '{13, 65536, 3, 10000}
      },
      '{'{1, 97200, 6, 2000}, '{4, 291600, 0, 4000}, '{11, 77760, 5, 2000}, '{0, 0, 0, 0}},
      '{'{1, 291600, 6, 2000}, '{0, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 0, 0, 0}}
  };

  // Run a session with the long windows of one plan. The bursts packed after a
  // window use profile 0, which has no guard or preamble, so that several of
  // them arm while the window is still open.
  task automatic run_long_session(int plan, longint first_frame, int frames, int lead,
                                  int drift_margin, int spacing);
    for (int k = 0; k < LONG_PLANS; k++) begin
      longint frame = first_frame + LONG_PLAN[plan][k][0];
      if (LONG_PLAN[plan][k][1] == 0) continue;
      long_length[frame] = LONG_PLAN[plan][k][1];
      long_pulses[frame] = LONG_PLAN[plan][k][2];
      long_offset[frame] = random_range(LONG_PLAN[plan][k][3], LONG_PLAN[plan][k][3] + 8000);
    end
    tight_profile = 1;
    run_session(first_frame, frames, lead, drift_margin, spacing, 1, -1, -1,
                (frames - 1) * WORDS + 40000);
    tight_profile = 0;
    check(long_length.size() == 0, $sformatf("%0d long windows not placed", long_length.size()));
    long_length.delete();
    long_offset.delete();
    long_pulses.delete();
  endtask

  // Deliver bursts and then quiet windows one at a time, each accepted d words
  // before its earliest strobe or window word, for every d from 0 to 40. The
  // late threshold and the arming decision both lie inside this range.
  task automatic generate_sweep(longint first_frame);
    longint position = first_frame * WORDS + 3000;
    for (int kind = 0; kind < 2; kind++) begin
      for (int d = 0; d <= 40; d++) begin
        item_c entry = new();
        int profile = d % NUM_PROFILES;
        entry.index = item_count++;
        entry.kind = (kind == 0) ? EXPECT_BURST : EXPECT_WINDOW;
        entry.onu = 1 + d + 50 * kind;
        entry.start = position;
        entry.map_frame = position / WORDS;
        entry.word = int'(position - entry.map_frame * WORDS);
        if (kind == 0) begin
          set_offsets(entry, profile);
          entry.due = position - entry.lead - 2 - d;
          true_residual[entry.onu] = 0;
          add_pulse(entry.onu, position);
        end else begin
          entry.length = 60;
          entry.due = position - d;
          if (d % 2 == 0) add_pulse(-1, position + 30);
        end
        deliveries.push_back(entry);
        sweep_records++;
        position += 600;
      end
    end
  endtask

  // Run one session from a fresh word domain
  task automatic run_session(longint first_frame, int frames, int lead, int drift_margin,
                             int spacing, int eqd_count, int late_frame, int core_down_frame,
                             longint reset_at_word);
    longint late_at = 0;
    lead_frames = lead;
    margin = drift_margin;
    density = spacing;
    reset_frame = first_frame;
    session_start = first_frame * WORDS;
    model_reset();
    deliveries.delete();
    pulse_at.delete();
    silent_from.delete();
    silent_to.delete();
    tight_after = 0;
    long_from   = -1;
    long_until  = -2;
    expected_events.delete();
    for (int onu = 0; onu < NUM_ONUS; onu++) begin
      true_residual[onu] = random_range(-2, 2);
      drift_direction[onu] = 0;
      last_burst[onu] = -1000000;
      pulse_history[onu].delete();
    end
    new_profiles();
    cursor = session_start + 1500;

    // A few ONUs drift fast enough to reach the ends of the residual field
    drifters.delete();
    for (int k = 0; k < 6; k++) begin
      int onu = int'($urandom % NUM_ONUS);
      drift_direction[onu] = (k % 2) ? 1 : -1;
      drifters.push_back(onu);
    end

    // Plan every map of the session ahead of time, or the sweep of the late threshold
    if (frames == 0) generate_sweep(first_frame);
    for (longint frame = first_frame; frame < first_frame + frames; frame++) begin
      bit late_map = (frame == first_frame + late_frame);
      if (late_map) late_at = frame * WORDS + random_range(3000, 20000);
      generate_map(frame, late_map, late_at, (frame > first_frame + 1) ? eqd_count : 0);
    end
    $display("[%0t] session at frame %0d: %0d records, lead %0d, margin %0d", $time, first_frame,
             deliveries.size(), lead, drift_margin);
    $fflush();

    // Release the word domain
    @(negedge clk);
    running = 1;
    rst_n   = 1'b1;
    core_up = 1'b1;
    if (core_down_frame >= 0) begin
      wait_until((first_frame + core_down_frame) * WORDS + random_range(100, 30000));
      core_down_from  = now_abs;
      core_down_until = now_abs + random_range(3000, 8000);
      @(negedge clk);
      core_up = 1'b0;
      wait_until(core_down_until);
      @(negedge clk);
      core_up = 1'b1;
    end
    wait_until(first_frame * WORDS + reset_at_word);

    // Compare the late count, then reset the word domain in mid-run
    check(dut.u_result.late_count_q == 32'(late_expected), $sformatf(
          "late records %0d, model %0d", dut.u_result.late_count_q, late_expected));
    check(dut.u_result.dropped_count_q == 0, "results dropped");
    foreach (expected_events[k]) begin
      if (!expected_events[k].optional && now_abs - expected_events[k].at > 200) begin
        check(0, $sformatf("missing %s before reset", expected_events[k].value.kind.name()));
      end
    end
    @(negedge clk);
    rst_n   = 1'b0;
    running = 0;
    repeat (random_range(3, 20)) @(negedge clk);
    expected_events.delete();
  endtask

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (5) @(negedge clk);

    // Frame numbers that cross the 16-bit wrap, EqD notices and a late map
    begin_test("wrap_eqd_late");
    run_session(longint'(32'h0000_FFFA), 9, 4, 1, 300, 2, 5, -1, 8 * WORDS + 24000);
    end_test();

    // Short lead, tight spacing and a core reset in mid-run
    begin_test("tight_core_down");
    run_session(0, 7, 2, 1, 40, 1, -1, 3, 6 * WORDS + 100);
    end_test();

    // Long lead with a nearly full table of small bursts
    begin_test("full_table");
    small_bursts = 1;
    peak_stored  = 0;
    run_session(0, 11, 8, 2, 8, 1, -1, -1, 10 * WORDS + 3000);
    small_bursts = 0;
    check(peak_stored > 4000, $sformatf("table filled to %0d records", peak_stored));
    end_test();

    // Bursts of one or two words with no guard, so delimiter windows overlap
    begin_test("overlapping_windows");
    overlap_mode = 1;
    run_session(longint'(32'h0001_0000), 4, 2, 1, 30, 0, -1, -1, 3 * WORDS + 20000);
    overlap_mode = 0;
    end_test();

    // Wide margin, sparse bursts, late map early in the session
    begin_test("sparse_late");
    run_session(longint'(32'h1234_5678), 6, 3, 3, 2000, 2, 3, 4, 5 * WORDS + 40000);
    end_test();

    // Windows of one, two and six frames across the 16-bit frame wrap
    begin_test("long_windows");
    run_long_session(0, longint'(32'h0000_FFFB), 16, 4, 1, 300);
    end_test();

    // Long lead and small bursts, a silent six-frame window and a 20 km discovery spread
    begin_test("long_windows_dense");
    small_bursts = 1;
    run_long_session(1, longint'(32'h0002_0000), 15, 8, 2, 8);
    small_bursts = 0;
    end_test();

    // The largest slot demand the specification allows: a six-frame window at
    // lead 8, full maps of 512 records, and 40 one-word bursts of a profile
    // with no guard or preamble packed against the window's end at margin 1.
    // Every record must find a free slot when it reaches its arming word.
    begin_test("slots_behind_window");
    small_bursts = 1;
    worst_packing = 1;
    peak_slots = 0;
    peak_slots_long = 0;
    run_long_session(2, longint'(32'h0003_0000), 10, 8, 1, 8);
    small_bursts = 0;
    worst_packing = 0;
    check(peak_slots_long >= 3, $sformatf("%0d slots used behind the window", peak_slots_long));
    $display("[%0t] slots behind a six-frame window: peak %0d while open, %0d over the session",
             $time, peak_slots_long, peak_slots);
    end_test();

    // Records accepted one word apart across the arming decision and the late threshold
    begin_test("late_threshold");
    sweep_late = late_total;
    run_session(longint'(32'h0004_0000), 0, 2, 1, 0, 0, -1, -1, 60000);
    sweep_late = late_total - sweep_late;
    check(sweep_records == 82 && sweep_late >= 10 && sweep_late <= sweep_records - 10, $sformatf(
          "%0d of %0d swept records late", sweep_late, sweep_records));
    $display("[%0t] late threshold: %0d of %0d swept records late", $time, sweep_late,
             sweep_records);
    end_test();

    // Cases the random sessions must have reached
    begin_test("coverage");
    check(cover_saturated > 0, "saturated residual");
    check(cover_kept > 0, "burst of an earlier map after an EqD notice");
    check(cover_after_eqd > 0, "burst of the effective map");
    check(cover_spanning > 0, "burst starting in the next frame");
    check(cover_deactivated > 0, "deactivated result");
    check(cover_late_window > 0, "late quiet window");
    check(late_total > 0 && ranging_seen > 0 && silent_seen > 0, "late, ranging and silent");
    check(cover_overlap > 0, "delimiter in two windows");
    check(cover_pairs > 0, "burst armed before its ONU's previous match");
    check(cover_spanning_kept > 0, "burst of an earlier map in the effective frame");
    check(cover_long_windows == 8, $sformatf("%0d long windows placed", cover_long_windows));
    check(cover_long_ranging >= 30, $sformatf("%0d pulses in long windows", cover_long_ranging));
    check(cover_long_silent == 2, $sformatf("%0d silent long windows", cover_long_silent));
    check(longest_ranging_word == 291599, $sformatf("longest ranging word %0d", longest_ranging_word
          ));
    check(cover_long_boundary > 0, "pulse at word 0 of a frame inside a long window");
    check(cover_before_long > 0 && cover_after_long > 0, "bursts packed against a long window");
    check(cover_armed_behind_long > 0, "record armed while a long window is open");
    check(peak_slots_long >= 3, $sformatf("%0d slots used behind a long window", peak_slots_long));
    $display("saturated %0d, kept %0d, after EqD %0d, spanning %0d, deactivated %0d,",
             cover_saturated, cover_kept, cover_after_eqd, cover_spanning, cover_deactivated);
    $display("late windows %0d, peak table %0d, overlaps %0d, pairs %0d, spanning kept %0d",
             cover_late_window, peak_stored, cover_overlap, cover_pairs, cover_spanning_kept);
    $display("long windows %0d, long ranging %0d, long silent %0d, longest word %0d,",
             cover_long_windows, cover_long_ranging, cover_long_silent, longest_ranging_word);
    $display("packed before %0d, after %0d, armed behind %0d, peak slots %0d", cover_before_long,
             cover_after_long, cover_armed_behind_long, peak_slots_long);
    end_test();

    $display("%0d strobes, %0d results (%0d match, %0d missing, %0d unexpected, %0d ranging,",
             strobes_seen, events_seen, matches_seen, missing_seen, unexpected_seen, ranging_seen);
    $display("%0d silent), %0d late records, %0d checks", silent_seen, late_total, checks);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
