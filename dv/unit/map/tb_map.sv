// Map unit testbench

module tb_map;
  import elw_pkg::*;

  localparam int FRAMES = 64;
  localparam int RESTART_CASES = 8;
  localparam int ALL_FRAMES = FRAMES + RESTART_CASES;
  localparam int RESTART_DEADLINE = 400;
  localparam int FRAME_CYCLES = 5000;
  localparam int DEADLINE = 3000;
  localparam int FIRST_TICK = 400;
  localparam frame_t FIRST_FRAME = 32'h0002_FFF0;

  typedef enum int {
    MODE_NORMAL,
    MODE_FULL,
    MODE_STALL_FALLBACK,
    MODE_STALL_LOST,
    MODE_FALLBACK_LAST,
    MODE_OVERRUN,
    MODE_RESTART,
    MODE_EDGE_IN,
    MODE_EDGE_OUT,
    MODE_REPLAY_CUT,
    MODE_MANY_FALLBACK,
    MODE_MANY_LOST,
    MODE_LOOKUP_CUT,
    MODE_LOOKUP_CUT_LOST
  } frame_mode_e;

  typedef struct {
    logic [63:0] data;
    logic last;
    longint cycle;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  config_t config_value;
  onu_entry_t onu_active[NUM_ONUS];
  profile_entry_t profile_active[NUM_PROFILES];
  logic frame_tick;
  logic timeline_restart;
  logic replay_restart;
  logic directed_restart;
  logic restart_hold;
  logic timeline_live;
  logic build_start;
  frame_t build_frame;
  logic build_valid;
  logic build_ready;
  map_entry_t build_data;
  logic build_last;
  logic eqd_valid;
  logic eqd_ready;
  map_eqd_t eqd_data;
  logic eqd_last;
  logic m_tvalid;
  logic m_tready;
  logic [63:0] m_tdata;
  logic m_tlast;
  logic seal_valid;
  frame_t seal_frame;
  logic booking_request;
  booking_ref_t booking_ref;
  logic booking_response;
  len_t booking_words;
  logic booking_lost_valid;
  logic booking_lost_ready;
  booking_ref_t booking_lost;
  logic expect_valid;
  logic expect_ready;
  logic expect_ready_random;
  expect_rec_t expect_data;
  logic granted_valid;
  logic granted_ready;
  byte_count_t granted_data;
  logic commit_valid;
  map_commit_t commit_data;
  logic refund_valid;
  logic refund_ready;
  refund_t refund_data;
  event_t event_data;

  elw_map #(
      .CHANNEL(1)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .config_i            (config_value),
      .onu_active_i        (onu_active),
      .profile_active_i    (profile_active),
      .frame_tick_i        (frame_tick),
      .rx_frame_i          ('0),
      .timeline_restart_i  (timeline_restart || replay_restart || directed_restart),
      .timeline_live_i     (timeline_live),
      .build_start_i       (build_start),
      .build_frame_i       (build_frame),
      .build_valid_i       (build_valid),
      .build_ready_o       (build_ready),
      .build_i             (build_data),
      .build_last_i        (build_last),
      .eqd_valid_i         (eqd_valid),
      .eqd_ready_o         (eqd_ready),
      .eqd_i               (eqd_data),
      .eqd_last_i          (eqd_last),
      .m_grant_tvalid_o    (m_tvalid),
      .m_grant_tready_i    (m_tready),
      .m_grant_tdata_o     (m_tdata),
      .m_grant_tlast_o     (m_tlast),
      .seal_valid_o        (seal_valid),
      .seal_frame_o        (seal_frame),
      .booking_request_o   (booking_request),
      .booking_ref_o       (booking_ref),
      .booking_response_i  (booking_response),
      .booking_words_i     (booking_words),
      .booking_lost_valid_o(booking_lost_valid),
      .booking_lost_ready_i(booking_lost_ready),
      .booking_lost_o      (booking_lost),
      .restart_hold_o      (restart_hold),
      .expect_valid_o      (expect_valid),
      .expect_ready_i      (expect_ready),
      .expect_o            (expect_data),
      .granted_valid_o     (granted_valid),
      .granted_ready_i     (granted_ready),
      .granted_o           (granted_data),
      .commit_valid_o      (commit_valid),
      .commit_o            (commit_data),
      .refund_valid_o      (refund_valid),
      .refund_ready_i      (refund_ready),
      .refund_o            (refund_data),
      .event_o             (event_data)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  frame_mode_e mode[ALL_FRAMES];
  int stall_beat[ALL_FRAMES];
  int stall_delay[ALL_FRAMES];
  bit many[ALL_FRAMES];
  longint answered_cycle[ALL_FRAMES];
  longint tick_cycle[ALL_FRAMES];
  longint start_cycle[ALL_FRAMES];
  longint deadline_cycle[ALL_FRAMES];
  longint next_tick_cycle[ALL_FRAMES];
  longint restart_cycle[ALL_FRAMES];
  int cut_after[ALL_FRAMES];
  longint cut_cycle[ALL_FRAMES];
  int cut_expects[ALL_FRAMES];
  logic cut_active;
  map_entry_t entries[ALL_FRAMES][$];
  map_eqd_t eqds[ALL_FRAMES][$];
  len_t booked[logic [ENTRY_W+FRAME_W-1:0]];

  beat_t beats[$];
  map_commit_t commits[$];
  expect_rec_t expects[$];
  byte_count_t granteds[$];
  refund_t refunds[$];
  booking_ref_t lost_bookings[$];
  frame_t seals[$];
  event_t events[$];
  booking_ref_t requests[$];

  function automatic frame_t frame_of(int f);
    return FIRST_FRAME + frame_t'(f);
  endfunction

  function automatic int index_of(frame_t frame);
    return int'(frame - FIRST_FRAME);
  endfunction

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock, cycle count and monitors
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_tvalid && m_tready) begin
        beats.push_back('{data: m_tdata, last: m_tlast, cycle: cycle});
      end
      if (commit_valid) begin
        commits.push_back(commit_data);
      end
      if (expect_valid && expect_ready) begin
        expects.push_back(expect_data);
        check(!cut_active, $sformatf(
              "expected arrival of frame %0d taken across a word reset", expect_data.frame));
      end
      if (granted_valid && granted_ready) begin
        granteds.push_back(granted_data);
      end
      if (refund_valid && refund_ready) begin
        refunds.push_back(refund_data);
      end
      if (booking_lost_valid && booking_lost_ready) begin
        lost_bookings.push_back(booking_lost);
      end
      if (seal_valid) begin
        seals.push_back(seal_frame);
      end
      if (event_data.valid) begin
        events.push_back(event_data);
      end
    end
    cycle <= cycle + 1;
  end

  // Time each replay from its scan request to its end, which must lie within a frame
  longint scan_cycle[2];
  longint replay_longest = 0;
  logic [1:0] replay_pending_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (u_dut.u_replay.scan_valid_i && (u_dut.u_replay.scan_buffer_i == 1'(b))) begin
          scan_cycle[b] = cycle;
        end
        if (replay_pending_q[b] && !u_dut.u_replay.pending_q[b] &&
            (cycle - scan_cycle[b] > replay_longest)) begin
          replay_longest = cycle - scan_cycle[b];
        end
      end
      replay_pending_q <= u_dut.u_replay.pending_q;
    end
  end

  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus generation
  // ---------------------------------------------------------------------------

  // Quiet window lengths, mostly up to six frames and some at the 16-bit edge
  function automatic window_len_t window_length(bit short_only);
    int pick = $urandom_range(9);
    if (short_only || pick < 3) return window_len_t'(1 + $urandom_range(300));
    case (pick)
      3: return window_len_t'(65535);
      4: return window_len_t'(65536);
      5: return window_len_t'(WORDS_PER_FRAME);
      6: return window_len_t'(77760);
      7: return window_len_t'(2 * WORDS_PER_FRAME);
      8: return window_len_t'(MAX_WINDOW_WORDS);
      default: return window_len_t'($urandom_range(1, MAX_WINDOW_WORDS));
    endcase
  endfunction

  // Build a random map in ascending start word, sometimes running past the frame end. A map with
  // many placeholders gives most of its records to fronthaul entries.
  function automatic void make_map(int f, int records, bit fronthaul_heavy = 0);
    int cursor;
    int entry_next;
    int eqd_total;
    map_entry_t e;
    entries[f].delete();
    eqds[f].delete();
    cursor = ($urandom_range(3) == 0) ? 46000 + $urandom_range(2000) : $urandom_range(500);
    if (records > 100) cursor = $urandom_range(200);
    entry_next = $urandom_range(20);
    while (entries[f].size() < records && cursor < 64000) begin
      int kind;
      int parts;
      kind = (fronthaul_heavy && $urandom_range(3) != 0) ? 2 : $urandom_range(9);
      parts = 1;
      e = '0;
      e.grant.rec_type = MAP_GRANT;
      e.grant.onu = onu_t'($urandom);
      e.grant.queue = queue_t'($urandom);
      e.grant.profile = profile_t'($urandom);
      e.grant.length = len_t'(1 + $urandom_range(records > 100 ? 40 : 300));
      e.grant.flags.first = 1'b1;
      e.grant.start_word = word_t'(cursor);
      if (kind < 2) begin
        e.grant.flags.fixed = 1'b1;
        parts = 1 + $urandom_range(2);
      end else if (kind < 4 && entry_next < 127) begin
        e.placeholder = 1'b1;
        e.entry = entry_index_t'(entry_next);
        entry_next += fronthaul_heavy ? 1 : 1 + $urandom_range(3);
        e.grant.flags.fronthaul = 1'b1;
      end else if (kind == 4 && cursor < WORDS_PER_FRAME) begin
        window_len_t length;
        e.grant.flags.ranging = 1'b1;
        e.grant.flags.discovery = $urandom_range(1);
        e.grant.queue = '0;
        if (e.grant.flags.discovery) e.grant.onu = '0;
        length = window_length(records > 100);
        {e.grant.length_high, e.grant.length} = length;

        // A window that runs past the last start word ends its map
        if (cursor + int'(length) > 65535) begin
          entries[f].push_back(e);
          break;
        end
      end else begin
        parts = 1 + $urandom_range(2);
      end
      for (int p = 0; p < parts && entries[f].size() < records; p++) begin
        if (p > 0) begin
          e.grant.flags = '0;
          e.grant.queue = queue_t'($urandom);
          e.grant.start_word = word_t'(cursor);
          e.grant.length = len_t'(1 + $urandom_range(records > 100 ? 20 : 200));
        end
        if (cursor + e.grant.length > 65535) break;
        entries[f].push_back(e);
        cursor += e.grant.length;
      end
      cursor += 1 + $urandom_range(records > 100 ? 30 : 400);
    end
    eqd_total = $urandom_range(MAX_EQD_PER_FRAME);
    for (int k = 0; k < eqd_total; k++) begin
      map_eqd_t q;
      q = '0;
      q.rec_type = MAP_EQD;
      q.onu = onu_t'($urandom);
      q.eqd = eqd_t'($urandom);
      q.effective_frame = frame_of(f);
      eqds[f].push_back(q);
    end
  endfunction

  function automatic int placeholders_of(int f);
    int count = 0;
    foreach (entries[f][k]) count += int'(entries[f][k].placeholder);
    return count;
  endfunction

  // Start an overrun build after its deadline, and end a lookup-cut build shortly before its
  // deadline, so that the deadline comes while its slow lookups run
  function automatic longint build_begin(int f);
    if (mode[f] == MODE_OVERRUN) return deadline_cycle[f] + 100 + $urandom_range(400);
    if (mode[f] inside {MODE_LOOKUP_CUT, MODE_LOOKUP_CUT_LOST}) begin
      return deadline_cycle[f] - 250 - 3 * longint'(entries[f].size());
    end
    return start_cycle[f] + 50 + $urandom_range(600);
  endfunction

  // Placement neighbour, one record per beat and a terminator
  task automatic send_build(int f, longint begin_cycle);
    wait_cycle(begin_cycle);
    for (int k = 0; k <= entries[f].size(); k++) begin
      build_valid = 1'b1;
      if (k < entries[f].size()) begin
        build_data = entries[f][k];
        build_last = 1'b0;
      end else begin
        build_data = '0;
        build_last = 1'b1;
      end
      while (!build_ready) @(negedge clk);
      @(negedge clk);
      build_valid = 1'b0;
      build_data  = 'x;
      build_last  = 1'bx;
      repeat ($urandom_range(3) == 0 ? $urandom_range(3) : 0) @(negedge clk);
    end
  endtask

  // Equalization neighbour
  task automatic send_eqd(int f);
    repeat (2 + $urandom_range(20)) @(negedge clk);
    for (int k = 0; k <= eqds[f].size(); k++) begin
      eqd_valid = 1'b1;
      if (k < eqds[f].size()) begin
        eqd_data = eqds[f][k];
        eqd_last = 1'b0;
      end else begin
        eqd_data = '0;
        eqd_last = 1'b1;
      end
      while (!eqd_ready) @(negedge clk);
      @(negedge clk);
      eqd_valid = 1'b0;
      eqd_data  = 'x;
      eqd_last  = 1'bx;
    end
  endtask

  // Booking store neighbour, one request at a time with a random latency
  initial begin
    booking_response = 1'b0;
    booking_words = '0;
    forever begin
      @(negedge clk);
      if (rst_n && booking_request) begin
        int f;
        len_t words;
        logic [ENTRY_W+FRAME_W-1:0] key;
        bit found;
        requests.push_back(booking_ref);
        check(seals.size() > 0 && seals[$] == booking_ref.frame, "booking request before its seal");
        f = index_of(booking_ref.frame);
        key = {booking_ref.entry, booking_ref.frame};
        words = '0;
        found = 0;
        if (f >= 0 && f < ALL_FRAMES) begin
          foreach (entries[f][k]) begin
            if (entries[f][k].placeholder && entries[f][k].entry == booking_ref.entry) begin
              words = (!many[f] && $urandom_range(2) == 0) ? '0 :
                  len_t'($urandom_range(1, int'(entries[f][k].grant.length)));
              found = 1;
            end
          end
        end
        check(found, "booking request for an unknown placeholder");

        // Answer a repeated lookup as the first, since the booking store holds the occurrence
        if (booked.exists(key)) words = booked[key];
        booked[key] = words;

        // Answer slowly where the deadline is to come during the lookups
        if (f >= 0 && f < ALL_FRAMES && mode[f] inside {MODE_LOOKUP_CUT, MODE_LOOKUP_CUT_LOST}) begin
          repeat (20 + $urandom_range(40)) @(negedge clk);
        end else begin
          repeat ($urandom_range(8)) @(negedge clk);
        end
        if (f >= 0 && f < ALL_FRAMES) answered_cycle[f] = cycle;
        booking_response = 1'b1;
        booking_words = words;
        @(negedge clk);
        booking_response = 1'b0;
        booking_words = 'x;
      end
    end
  end

  // Random ready on the replay outputs
  bit lost_hold = 0;

  always @(negedge clk) begin
    expect_ready_random <= ($urandom_range(99) < 60);
    granted_ready <= ($urandom_range(99) < 70);
    refund_ready <= ($urandom_range(99) < 50);
    booking_lost_ready <= !lost_hold && ($urandom_range(99) < 40);
  end

  // ---------------------------------------------------------------------------
  // Word reset during a replay
  // ---------------------------------------------------------------------------

  // The replay of a MODE_REPLAY_CUT frame is cut by a word reset once a few of
  // its expected arrivals are taken. The port then stops, as the clock-crossing
  // FIFO does in reset. It is ready again a cycle before the restart, as the
  // FIFO is when its reset synchronizer resolves a cycle before the word-up
  // one, and the timeline is live from the cycle after the restart.
  logic cut_ready;

  assign expect_ready = cut_active ? cut_ready : expect_ready_random;

  initial begin
    cut_active = 1'b0;
    cut_ready = 1'b0;
    replay_restart = 1'b0;
    timeline_live = 1'b1;
    forever begin
      int f;
      int first;
      longint give_up;
      @(negedge clk);
      if (!(rst_n && commit_valid && commit_data.outcome != COMMIT_LOST)) continue;
      f = index_of(commit_data.frame);
      if (f < 0 || f >= FRAMES || mode[f] != MODE_REPLAY_CUT) continue;

      // Wait for the first expected arrivals of the frame
      first   = expects.size();
      give_up = cycle + 2000;
      while (expects.size() < first + cut_after[f] && cycle < give_up) @(negedge clk);
      check(expects.size() == first + cut_after[f], $sformatf(
            "frame %0d: %0d expected arrivals taken before the word reset, %0d wanted",
            f,
            expects.size() - first,
            cut_after[f]
            ));

      // Drop the word domain, then restart the timeline
      cut_active = 1'b1;
      timeline_live = 1'b0;
      cut_cycle[f] = cycle;
      cut_expects[f] = expects.size();
      $display("frame %0d: word reset after %0d expected arrivals of its replay", f, cut_after[f]);
      repeat (20 + $urandom_range(60)) @(negedge clk);
      cut_ready = 1'b1;
      @(negedge clk);
      replay_restart = 1'b1;
      @(negedge clk);
      replay_restart = 1'b0;
      cut_ready = 1'b0;
      cut_active = 1'b0;
      timeline_live = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Framer with stalls
  // ---------------------------------------------------------------------------

  bit controlled[ALL_FRAMES];
  bit framer_eager = 0;
  int control_frame = -1;
  int control_count;
  int control_state = 0;
  longint stall_end;
  bit fallback_seen;

  function automatic bit is_header(logic [63:0] data, map_kind_e kind, frame_t frame);
    map_header_t h;
    h = map_header_t'(data);
    return h.rec_type == MAP_HEADER && h.kind == kind && h.frame == frame;
  endfunction

  always @(negedge clk) begin
    bit ready;
    int f;
    map_header_t held;
    held  = map_header_t'(m_tdata);
    ready = ($urandom_range(99) < 75);
    if (!rst_n) begin
      control_state = 0;
    end else begin
      if (control_state == 0 && m_tvalid && held.rec_type == MAP_HEADER &&
          held.kind == MAP_NORMAL) begin
        f = index_of(held.frame);
        if (f >= 0 && f < FRAMES && !controlled[f] &&
            mode[f] inside {MODE_STALL_FALLBACK, MODE_STALL_LOST, MODE_FALLBACK_LAST,
                            MODE_RESTART, MODE_EDGE_IN, MODE_EDGE_OUT, MODE_MANY_FALLBACK,
                            MODE_MANY_LOST}) begin
          controlled[f] = 1'b1;
          control_frame = f;
          control_count = 0;
          control_state = (mode[f] inside {MODE_EDGE_IN, MODE_EDGE_OUT}) ? 5 : 1;
          fallback_seen = 0;
        end
      end

      // Hold the last beat of a fallback that its lookups left for later past the tick
      if (control_state == 0 && m_tvalid && held.rec_type == MAP_HEADER &&
          held.kind == MAP_FALLBACK) begin
        f = index_of(held.frame);
        if (f >= 0 && f < FRAMES && !controlled[f] && mode[f] == MODE_LOOKUP_CUT_LOST) begin
          controlled[f] = 1'b1;
          control_frame = f;
          control_state = 3;
          fallback_seen = 0;
        end
      end
      f = control_frame;
      unique case (control_state)
        1: begin
          if (control_count >= stall_beat[f]) begin
            ready = 1'b0;
            control_state = 2;
            if (mode[f] inside {MODE_STALL_LOST, MODE_MANY_LOST}) begin
              stall_end = next_tick_cycle[f] + stall_delay[f];
            end else if (mode[f] == MODE_RESTART) begin
              restart_cycle[f] = cycle + 20 + $urandom_range(80);
              stall_end = restart_cycle[f] + 30;
            end else begin
              stall_end = deadline_cycle[f] + stall_delay[f];
            end
          end else if (m_tvalid && ready) begin
            control_count++;
            if (m_tlast) control_state = 0;
          end
        end
        2: begin
          ready = 1'b0;
          if (mode[f] == MODE_RESTART && cycle == restart_cycle[f]) begin
            timeline_restart = 1'b1;
          end else begin
            timeline_restart = 1'b0;
          end
          if (cycle >= stall_end) begin
            control_state = (mode[f] == MODE_FALLBACK_LAST) ? 3 : 0;
          end
        end
        3: begin
          if (m_tvalid && is_header(m_tdata, MAP_FALLBACK, frame_of(f))) begin
            fallback_seen = 1;
          end
          if (fallback_seen && m_tvalid && m_tlast) begin
            ready = 1'b0;
            control_state = 4;
            stall_end = next_tick_cycle[f] + stall_delay[f];
          end
        end
        4: begin
          ready = 1'b0;
          if (cycle >= stall_end) control_state = 0;
        end

        // Hold the last beat of the normal map and release it on the deadline
        // cycle or the cycle after
        5: begin
          if (m_tvalid && m_tlast) begin
            ready = 1'b0;
            control_state = 6;
            stall_end = deadline_cycle[f] + ((mode[f] == MODE_EDGE_OUT) ? 1 : 0);
          end
        end
        6: begin
          ready = (cycle == stall_end);
          if (cycle == stall_end) control_state = 0;
        end
        default: begin
        end
      endcase
      if (framer_eager) ready = 1'b1;
    end
    m_tready = ready;
  end

  // ---------------------------------------------------------------------------
  // Reference model of Map emission
  // ---------------------------------------------------------------------------

  function automatic len_t length_of(int f, map_entry_t e);
    if (!e.placeholder) return e.grant.length;
    return booked[{e.entry, frame_of(f)}];
  endfunction

  function automatic void map_records(int f, bit fallback, output logic [63:0] records[$]);
    map_header_t h;
    map_grant_t  g;
    records.delete();
    foreach (eqds[f][k]) records.push_back(eqds[f][k]);
    foreach (entries[f][k]) begin
      g = entries[f][k].grant;
      g.length = length_of(f, entries[f][k]);
      if (fallback ? g.flags.fixed : !(entries[f][k].placeholder && g.length == 0)) begin
        records.push_back(g);
      end
    end
    h = '0;
    h.rec_type = MAP_HEADER;
    h.kind = fallback ? MAP_FALLBACK : MAP_NORMAL;
    h.count = 11'(records.size());
    h.frame = frame_of(f);
    records.push_front(h);
  endfunction

  function automatic expect_rec_t expect_at(int f, map_grant_t g, expect_kind_e kind);
    expect_rec_t x;
    x = '0;
    x.kind = kind;
    x.onu = g.onu;
    x.length = (kind == EXPECT_WINDOW) ? {g.length_high, g.length} : window_len_t'(g.length);
    x.frame = rframe_t'(frame_of(f));
    x.word = g.start_word;
    if (g.start_word >= WORDS_PER_FRAME) begin
      x.frame = x.frame + 1'b1;
      x.word  = g.start_word - word_t'(WORDS_PER_FRAME);
    end
    if (kind == EXPECT_BURST) begin
      x.deactivated = !onu_active[g.onu].active;
      x.rx_reset_offset = profile_active[onu_active[g.onu].profile].rx_reset_offset;
      x.agc_reset_offset = profile_active[onu_active[g.onu].profile].agc_reset_offset;
      x.cdr_lock_offset = profile_active[onu_active[g.onu].profile].cdr_lock_offset;
    end
    return x;
  endfunction

  // Replay, granted bytes, refunds and lost bookings for one outcome
  function automatic void replay(int f, map_outcome_e outcome, ref expect_rec_t want_expect[$],
                                 ref byte_count_t want_granted[$], ref refund_t want_refund[$],
                                 ref booking_ref_t want_lost[$]);
    expect_rec_t burst;
    bit burst_open = 0;
    if (outcome != COMMIT_LOST) begin
      foreach (eqds[f][k]) begin
        expect_rec_t x;
        x = '0;
        x.kind = EXPECT_EQD;
        x.onu = eqds[f][k].onu;
        x.frame = rframe_t'(frame_of(f));
        want_expect.push_back(x);
      end
    end
    foreach (entries[f][k]) begin
      map_grant_t g;
      bit kept;
      g = entries[f][k].grant;
      g.length = length_of(f, entries[f][k]);
      if (entries[f][k].placeholder && g.length == 0) continue;
      kept = (outcome == COMMIT_NORMAL) || (outcome == COMMIT_FALLBACK && g.flags.fixed);
      if (kept) begin
        if (g.flags.ranging || g.flags.first) begin
          if (burst_open) want_expect.push_back(burst);
          burst_open = 0;
        end
        if (g.flags.ranging) begin
          want_expect.push_back(expect_at(f, g, EXPECT_WINDOW));
        end else begin
          if (g.flags.first) begin
            burst = expect_at(f, g, EXPECT_BURST);
            burst_open = 1;
          end else begin
            burst.length += window_len_t'(g.length);
          end
          want_granted.push_back('{queue: g.queue, bytes: COUNTER_W'(g.length) * 8});
        end
      end else if (!g.flags.ranging) begin
        want_refund.push_back('{queue: g.queue, words: g.length});
        if (entries[f][k].placeholder) begin
          want_lost.push_back('{entry: entries[f][k].entry, frame: frame_of(f)});
        end
      end
    end
    if (burst_open) want_expect.push_back(burst);
  endfunction

  // Walk the accepted beats frame by frame and apply the deadline and tick rules
  task automatic check_stream();
    int bi = 0;
    map_commit_t want_commit[$];
    event_t want_event[$];
    expect_rec_t want_expect[$];
    byte_count_t want_granted[$];
    refund_t want_refund[$];
    booking_ref_t want_lost[$];
    logic [63:0] normal[$];
    logic [63:0] fallback[$];
    logic [63:0] abort_record;
    map_outcome_e outcome;
    int matched;
    int late;
    longint build_done;
    int normal_frames = 0;
    int fallback_frames = 0;
    int lost_frames = 0;
    int long_normal = 0;
    int long_fallback = 0;
    int cut_frames = 0;

    for (int f = 0; f < FRAMES; f++) begin
      map_records(f, 0, normal);
      map_records(f, 1, fallback);
      abort_record = map_abort_t'{rec_type: MAP_ABORT, reserved: '0, frame: frame_of(f)};

      // Take the normal map as far as it went
      matched = 0;
      late = 0;
      while (bi < beats.size() && matched < normal.size() && beats[bi].data == normal[matched] &&
             beats[bi].last == (matched == normal.size() - 1)) begin
        if (beats[bi].cycle > deadline_cycle[f]) late++;
        if (mode[f] == MODE_RESTART && beats[bi].cycle > restart_cycle[f]) late++;
        matched++;
        bi++;
      end
      check(late <= 1, $sformatf("frame %0d: more than the held beat after the deadline", f));

      if (mode[f] == MODE_RESTART) begin
        check(matched > 0, $sformatf("frame %0d: restart case did not open its map", f));
        check(
            matched < normal.size() && bi < beats.size() && beats[bi].data == abort_record &&
              beats[bi].last,
            $sformatf("frame %0d: no abort after a restart", f));
        bi++;
        $display("frame %0d: restart after %0d beats, abort sent", f, matched);
        continue;
      end

      if (mode[f] == MODE_OVERRUN) begin
        check(matched == 0, $sformatf("frame %0d: overrun frame sent records", f));
        outcome = COMMIT_LOST;
        want_event.push_back('{valid: 1'b1, event_type: EVT_BUILD_OVERRUN, id: 16'd1,
                             frame: rframe_t'(frame_of(f)), data: '0});
        want_event.push_back('{valid: 1'b1, event_type: EVT_MAP_LOST, id: 16'd1,
                             frame: rframe_t'(frame_of(f)), data: '0});
      end else if (matched == normal.size() && beats[bi-1].cycle <= deadline_cycle[f]) begin
        outcome = COMMIT_NORMAL;
      end else begin
        // Abort after the held beat, then the fallback
        if (matched > 0) begin
          check(bi < beats.size() && beats[bi].data == abort_record && beats[bi].last, $sformatf(
                "frame %0d: no abort after the normal map", f));
          bi++;
        end
        matched = 0;
        late = 0;
        while (bi < beats.size() && matched < fallback.size() &&
               beats[bi].data == fallback[matched] &&
               beats[bi].last == (matched == fallback.size() - 1)) begin
          if (beats[bi].cycle > next_tick_cycle[f]) late++;
          matched++;
          bi++;
        end
        check(late <= 1, $sformatf("frame %0d: more than the held beat after the tick", f));
        // Expect EVT_MAP_FALLBACK only from a fallback that commits
        if (matched == fallback.size() && beats[bi-1].cycle <= next_tick_cycle[f]) begin
          outcome = COMMIT_FALLBACK;
          want_event.push_back('{valid: 1'b1, event_type: EVT_MAP_FALLBACK, id: 16'd1,
                               frame: rframe_t'(frame_of(f)), data: '0});
        end else begin
          outcome = COMMIT_LOST;
          if (matched > 0) begin
            check(bi < beats.size() && beats[bi].data == abort_record && beats[bi].last, $sformatf(
                  "frame %0d: no abort after the fallback", f));
            bi++;
          end
          want_event.push_back('{valid: 1'b1, event_type: EVT_MAP_LOST, id: 16'd1,
                               frame: rframe_t'(frame_of(f)), data: '0});
        end
      end

      case (outcome)
        COMMIT_NORMAL: normal_frames++;
        COMMIT_FALLBACK: fallback_frames++;
        default: lost_frames++;
      endcase
      check_many(f, outcome);
      $display("frame %0d: mode %s, %0d records, outcome %s", f, mode[f].name(), entries[f].size(),
               outcome.name());
      foreach (entries[f][k]) begin
        if (entries[f][k].grant.flags.ranging && entries[f][k].grant.length_high != '0) begin
          if (outcome == COMMIT_NORMAL) long_normal++;
          if (outcome == COMMIT_FALLBACK) long_fallback++;
        end
      end
      want_commit.push_back('{outcome: outcome, frame: frame_of(f)});
      replay(f, outcome, want_expect, want_granted, want_refund, want_lost);

      // Expect every granted byte, refund and lost booking of a cut replay, but its expected
      // arrivals only up to its word reset
      if (mode[f] == MODE_REPLAY_CUT && cut_cycle[f] >= 0) begin
        check(want_expect.size() > cut_expects[f], $sformatf(
              "frame %0d: the word reset came after the last expected arrival", f));
        while (want_expect.size() > cut_expects[f]) void'(want_expect.pop_back());
        cut_frames++;
      end
    end

    check(bi == beats.size(), $sformatf(
          "%0d beats left over after the last frame", beats.size() - bi));
    check(normal_frames > 0 && fallback_frames > 0 && lost_frames > 0,
          "every outcome was exercised");

    // Compare the other streams in order
    check(commits.size() == want_commit.size(), $sformatf(
          "commits %0d, expected %0d", commits.size(), want_commit.size()));
    foreach (want_commit[k]) begin
      if (k < commits.size()) begin
        check(commits[k] == want_commit[k], $sformatf(
              "commit %0d: %p, expected %p", k, commits[k], want_commit[k]));
      end
    end
    check(events.size() == want_event.size(), $sformatf(
          "events %0d, expected %0d", events.size(), want_event.size()));
    foreach (want_event[k]) begin
      if (k < events.size()) begin
        check(events[k] == want_event[k], $sformatf(
              "event %0d: %p, expected %p", k, events[k], want_event[k]));
      end
    end
    check(expects.size() == want_expect.size(), $sformatf(
          "expected arrivals %0d, expected %0d", expects.size(), want_expect.size()));
    foreach (want_expect[k]) begin
      if (k < expects.size() && expects[k] != want_expect[k]) begin
        check(0, $sformatf("expect %0d: %p, expected %p", k, expects[k], want_expect[k]));
        break;
      end
    end
    check(granteds.size() == want_granted.size(), $sformatf(
          "granted %0d, expected %0d", granteds.size(), want_granted.size()));
    foreach (want_granted[k]) begin
      if (k < granteds.size() && granteds[k] != want_granted[k]) begin
        check(0, $sformatf("granted %0d: %p, expected %p", k, granteds[k], want_granted[k]));
        break;
      end
    end
    check(refunds.size() == want_refund.size(), $sformatf(
          "refunds %0d, expected %0d", refunds.size(), want_refund.size()));
    foreach (want_refund[k]) begin
      if (k < refunds.size() && refunds[k] != want_refund[k]) begin
        check(0, $sformatf("refund %0d: %p, expected %p", k, refunds[k], want_refund[k]));
        break;
      end
    end
    check(lost_bookings.size() == want_lost.size(), $sformatf(
          "lost bookings %0d, expected %0d", lost_bookings.size(), want_lost.size()));
    foreach (want_lost[k]) begin
      if (k < lost_bookings.size() && lost_bookings[k] != want_lost[k]) begin
        check(0, $sformatf("lost booking %0d: %p, expected %p", k, lost_bookings[k], want_lost[k]));
        break;
      end
    end
    $display("outcomes: %0d normal, %0d fallback, %0d lost", normal_frames, fallback_frames,
             lost_frames);
    $display("replays cut by a word reset: %0d", cut_frames);
    $display("longest replay: %0d cycles", replay_longest);
    check(replay_longest < FRAME_CYCLES, $sformatf(
          "a replay took %0d cycles, longer than a frame", replay_longest));
    check(cut_frames > 0, "a replay was cut by a word reset");
    check(long_normal > 0, "window longer than 65535 words in a normal map");
    check(long_fallback > 0, "window longer than 65535 words in a frame that fell back");
    check_windows();
  endtask

  // A many-placeholder frame reports more booked records than a few, and a lookup-cut frame
  // falls back while its lookups are still running
  task automatic check_many(int f, map_outcome_e outcome);
    int booked_records = 0;
    map_outcome_e wanted;
    if (!many[f]) return;
    foreach (entries[f][k]) begin
      if (entries[f][k].placeholder && length_of(f, entries[f][k]) != '0) booked_records++;
    end
    wanted = (mode[f] inside {MODE_MANY_FALLBACK, MODE_LOOKUP_CUT}) ? COMMIT_FALLBACK : COMMIT_LOST;
    $display(
        "frame %0d: %0d booked fronthaul records, last lookup answered %0d cycles after the deadline",
        f, booked_records, answered_cycle[f] - deadline_cycle[f]);
    check(booked_records >= 40, $sformatf(
          "frame %0d: %0d booked fronthaul records", f, booked_records));
    check(outcome == wanted, $sformatf(
          "frame %0d: outcome %s, expected %s", f, outcome.name(), wanted.name()));
    if (mode[f] inside {MODE_LOOKUP_CUT, MODE_LOOKUP_CUT_LOST}) begin
      check(answered_cycle[f] > deadline_cycle[f] + 100, $sformatf(
            "frame %0d: lookups ended before the deadline", f));
    end
  endtask

  // Read the accepted beats on their own: windows keep length_high, and no
  // fallback map holds one
  task automatic check_windows();
    map_kind_e kind = MAP_NORMAL;
    int long_sent = 0;
    int long_expected = 0;
    int fallback_windows = 0;
    foreach (beats[k]) begin
      map_header_t header;
      map_grant_t  grant;
      header = map_header_t'(beats[k].data);
      grant  = map_grant_t'(beats[k].data);
      if (header.rec_type == MAP_HEADER) kind = header.kind;
      if (grant.rec_type == MAP_GRANT && grant.flags.ranging) begin
        if (kind == MAP_FALLBACK) fallback_windows++;
        if (grant.length_high != '0) long_sent++;
      end
    end
    foreach (expects[k]) begin
      if (expects[k].kind == EXPECT_WINDOW && expects[k].length > window_len_t'(65535)) begin
        long_expected++;
      end
    end
    $display("windows over 65535 words: %0d sent, %0d replayed", long_sent, long_expected);
    check(fallback_windows == 0, $sformatf("%0d windows in fallback maps", fallback_windows));
    check(long_sent > 0, "window over 65535 words sent");
    check(long_expected > 0, "window over 65535 words replayed");
  endtask

  // Every placeholder of a frame is resolved once, and every frame is sealed in order
  task automatic check_bookings();
    int asked[logic [ENTRY_W+FRAME_W-1:0]];
    foreach (requests[k]) asked[{requests[k].entry, requests[k].frame}]++;
    for (int f = 0; f < FRAMES; f++) begin
      foreach (entries[f][k]) begin
        if (entries[f][k].placeholder) begin
          int times;
          times = asked[{entries[f][k].entry, frame_of(f)}];

          // A lookup left at the deadline is asked again after the outcome
          check(
              (times == 1) || ((times == 2) && (mode[f] inside {MODE_LOOKUP_CUT,
                                                                  MODE_LOOKUP_CUT_LOST})),
              $sformatf(
              "frame %0d: placeholder %0d resolved %0d times",
              f,
              entries[f][k].entry,
              asked[{
                entries[f][k].entry, frame_of(f)
              }]
              ));
        end
      end
    end
    check(seals.size() == FRAMES, $sformatf("%0d seals for %0d frames", seals.size(), FRAMES));
    foreach (seals[k]) begin
      check(seals[k] == frame_of(k), $sformatf("seal %0d names frame %0h", k, seals[k]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Restarts around the deferred lookups of a fallback
  // ---------------------------------------------------------------------------

  // Each case commits a fallback whose deadline left most of its lookups, then restarts the
  // timeline at one point of the lookups or of the replay
  typedef enum int {
    CUT_ON_TAKE,
    CUT_AFTER_COMMIT,
    CUT_LOOKUP,
    CUT_SCAN,
    CUT_HELD_LOST
  } cut_kind_e;

  cut_kind_e cut_kind;
  bit cut_armed = 0;
  int cut_lookup;
  int cut_delay;
  int cut_frame = -1;
  bit fallback_open = 0;
  longint commit_seen_cycle = -1;
  longint cut_fired_cycle = -1;
  int lookups_since_commit;
  longint last_lost_cycle = -1;
  longint hold_low_cycle = -1;
  longint hold_since;

  // Fire the restart on the registered signals of the DUT, which are steady at the falling edge
  always @(negedge clk) begin
    bit fire;
    map_header_t held;
    held = map_header_t'(m_tdata);
    fire = 1'b0;
    if (rst_n && cut_frame >= FRAMES) begin
      if (m_tvalid && m_tready && held.rec_type == MAP_HEADER && held.kind == MAP_FALLBACK &&
          held.frame == frame_of(
              cut_frame
          )) begin
        fallback_open = 1;
      end
      if (commit_valid && commit_data.frame == frame_of(cut_frame) && commit_seen_cycle < 0) begin
        commit_seen_cycle = cycle;
        lookups_since_commit = 0;
      end
      if (commit_seen_cycle >= 0 && booking_request) lookups_since_commit++;
    end
    if (rst_n && cut_armed) begin
      unique case (cut_kind)
        CUT_ON_TAKE: begin
          fire = fallback_open && m_tvalid && m_tlast && held.rec_type != MAP_ABORT;
        end
        CUT_AFTER_COMMIT: begin
          fire = (commit_seen_cycle >= 0) && (cycle >= commit_seen_cycle + cut_delay);
        end
        CUT_LOOKUP: begin
          fire = (lookups_since_commit == cut_lookup) && u_dut.u_emit.booking_pending_q;
        end
        CUT_SCAN: begin
          fire = (commit_seen_cycle >= 0) && u_dut.u_emit.resume_q && u_dut.u_emit.scan_now;
        end
        // Stop taking lost bookings after the first few, then restart on a held one
        default: begin
          if (!lost_hold && lost_bookings.size() >= cut_lookup) begin
            lost_hold  = 1;
            hold_since = cycle;
          end
          fire = lost_hold && (cycle > hold_since + 2) && booking_lost_valid;
        end
      endcase
      if (fire) begin
        cut_armed = 0;
        cut_fired_cycle = cycle;
      end
    end
    directed_restart = fire;
    if (rst_n && booking_lost_valid && booking_lost_ready) last_lost_cycle = cycle;
    if (rst_n && !restart_hold && cut_fired_cycle >= 0 && hold_low_cycle < 0 &&
        cycle > cut_fired_cycle + 1) begin
      hold_low_cycle = cycle;
    end
  end

  task automatic run_restart_case(int index, cut_kind_e kind, int choice);
    int f;
    int remaining;
    int asked[logic [ENTRY_W+FRAME_W-1:0]];
    expect_rec_t want_expect[$];
    byte_count_t want_granted[$];
    refund_t want_refund[$];
    booking_ref_t want_lost[$];
    string name;
    longint give_up;
    bit matching;

    f = FRAMES + index;
    mode[f] = MODE_LOOKUP_CUT;
    many[f] = 1;
    do make_map(f, 50 + $urandom_range(30), 1); while (placeholders_of(f) < 24);
    answered_cycle[f] = -1;

    // Start from reset with a short deadline and a framer that takes every beat
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    beats.delete();
    commits.delete();
    expects.delete();
    granteds.delete();
    refunds.delete();
    lost_bookings.delete();
    seals.delete();
    events.delete();
    requests.delete();
    config_value.map_deadline = DEADLINE_W'(RESTART_DEADLINE);
    framer_eager = 1;
    lost_hold = 0;
    cut_kind = kind;
    cut_frame = f;
    cut_lookup = 0;
    cut_delay = choice;
    fallback_open = 0;
    commit_seen_cycle = -1;
    cut_fired_cycle = -1;
    last_lost_cycle = -1;
    hold_low_cycle = -1;
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    frame_tick = 1'b1;
    @(negedge clk);
    frame_tick = 1'b0;
    @(negedge clk);
    build_start = 1'b1;
    build_frame = frame_of(f);
    @(negedge clk);
    build_start = 1'b0;
    cut_armed   = (kind == CUT_ON_TAKE);
    fork
      send_build(f, cycle + 5);
      send_eqd(f);
    join_none

    // Wait for the fallback to commit, then choose the lookup at which to restart
    give_up = cycle + 4000;
    while (commit_seen_cycle < 0 && cycle < give_up) @(negedge clk);
    remaining = placeholders_of(f) - int'(u_dut.u_emit.resolved_q);
    if (kind != CUT_ON_TAKE) begin
      cut_lookup = (kind == CUT_HELD_LOST) ? 2 : (choice == 0) ? 1 :
          (choice == 1) ? (remaining + 1) / 2 : remaining;
      cut_armed = 1;
    end

    // Let the lookups and the replay end, then release a held lost booking
    repeat (6000) begin
      @(negedge clk);
      if (lost_hold && cut_fired_cycle >= 0 && cycle > cut_fired_cycle + 20) lost_hold = 0;
    end
    cut_armed = 0;
    framer_eager = 0;

    name = $sformatf("restart case %0d (%s %0d)", index, kind.name(), choice);
    replay(f, COMMIT_FALLBACK, want_expect, want_granted, want_refund, want_lost);
    $display(
        "%s: restart %0d cycles after the commit, %0d of %0d lookups left then, %0d lost bookings",
        name, cut_fired_cycle - commit_seen_cycle, remaining, placeholders_of(f), want_lost.size());
    check(cut_fired_cycle >= 0, $sformatf("%s: no restart fired", name));
    check(
        commits.size() == 1 && commits[0].outcome == COMMIT_FALLBACK &&
          commits[0].frame == frame_of(
        f), $sformatf("%s: %0d commits", name, commits.size()));
    check(events.size() == 1 && events[0].event_type == EVT_MAP_FALLBACK, $sformatf(
          "%s: %0d events", name, events.size()));

    // Every placeholder is looked up, refunded and reported once
    foreach (requests[k]) asked[{requests[k].entry, requests[k].frame}]++;
    foreach (entries[f][k]) begin
      if (entries[f][k].placeholder) begin
        check(asked.exists({entries[f][k].entry, frame_of(f)}), $sformatf(
              "%s: placeholder %0d never looked up", name, entries[f][k].entry));
      end
    end
    matching = (granteds.size() == want_granted.size());
    foreach (want_granted[k]) if (matching && granteds[k] != want_granted[k]) matching = 0;
    check(matching, $sformatf(
          "%s: granted %0d, expected %0d", name, granteds.size(), want_granted.size()));
    matching = (refunds.size() == want_refund.size());
    foreach (want_refund[k]) if (matching && refunds[k] != want_refund[k]) matching = 0;
    check(matching, $sformatf(
          "%s: refunds %0d, expected %0d", name, refunds.size(), want_refund.size()));
    matching = (lost_bookings.size() == want_lost.size());
    foreach (want_lost[k]) if (matching && lost_bookings[k] != want_lost[k]) matching = 0;
    check(matching, $sformatf(
          "%s: lost bookings %0d, expected %0d", name, lost_bookings.size(), want_lost.size()));

    // The restart sweep waits for the last lost booking
    check(hold_low_cycle > last_lost_cycle, $sformatf(
          "%s: restart hold fell at %0d, last lost booking at %0d",
          name,
          hold_low_cycle,
          last_lost_cycle
          ));
  endtask

  task automatic run_restart_cases();
    $display("restart cases: %0d", RESTART_CASES);
    run_restart_case(0, CUT_ON_TAKE, 0);
    run_restart_case(1, CUT_AFTER_COMMIT, 1);
    run_restart_case(2, CUT_AFTER_COMMIT, 3 + $urandom_range(5));
    run_restart_case(3, CUT_LOOKUP, 0);
    run_restart_case(4, CUT_LOOKUP, 1);
    run_restart_case(5, CUT_LOOKUP, 2);
    run_restart_case(6, CUT_SCAN, 0);
    run_restart_case(7, CUT_HELD_LOST, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    frame_tick = 1'b0;
    timeline_restart = 1'b0;
    build_start = 1'b0;
    build_frame = '0;
    build_valid = 1'b0;
    build_data = '0;
    build_last = 1'b0;
    eqd_valid = 1'b0;
    eqd_data = '0;
    eqd_last = 1'b0;
    m_tready = 1'b0;
    config_value = '0;
    config_value.map_deadline = DEADLINE_W'(DEADLINE);
    foreach (onu_active[o]) begin
      onu_active[o] = onu_entry_t'($urandom);
    end
    foreach (profile_active[p]) begin
      profile_active[p] = profile_entry_t'({$urandom, $urandom});
    end

    // Choose a mode and a stall point per frame
    for (int f = 0; f < FRAMES; f++) begin
      int pick;
      pick = $urandom_range(99);
      mode[f] = (pick < 40) ? MODE_NORMAL : (pick < 50) ? MODE_STALL_FALLBACK :
          (pick < 60) ? MODE_STALL_LOST : (pick < 70) ? MODE_FALLBACK_LAST :
          (pick < 78) ? MODE_OVERRUN : (pick < 84) ? MODE_RESTART :
          (pick < 88) ? MODE_EDGE_IN : (pick < 92) ? MODE_EDGE_OUT :
          (pick < 96) ? MODE_REPLAY_CUT : MODE_FULL;
      if (f < 2) mode[f] = MODE_NORMAL;
      if (f == 2) mode[f] = MODE_FULL;
      if (f == 3) mode[f] = MODE_STALL_FALLBACK;
      if (f == 4) mode[f] = MODE_FALLBACK_LAST;
      if (f == 5) mode[f] = MODE_STALL_LOST;
      if (f == 6) mode[f] = MODE_OVERRUN;
      if (f == 7) mode[f] = MODE_NORMAL;
      if (f == 8) mode[f] = MODE_RESTART;
      if (f == 9) mode[f] = MODE_EDGE_IN;
      if (f == 10) mode[f] = MODE_EDGE_OUT;
      if (f == 11) mode[f] = MODE_REPLAY_CUT;
      if (f == 12) mode[f] = MODE_MANY_FALLBACK;
      if (f == 13) mode[f] = MODE_MANY_LOST;
      if (f == 14) mode[f] = MODE_LOOKUP_CUT;
      if (f == 15) mode[f] = MODE_LOOKUP_CUT_LOST;
      if (f == 16) mode[f] = MODE_NORMAL;
      if (f == FRAMES - 1) mode[f] = MODE_NORMAL;
      if (mode[f] == MODE_RESTART) mode[f-1] = MODE_NORMAL;

      // Give the many-placeholder frames more booked fronthaul records than a map usually has
      many[f] = mode[f] inside {MODE_MANY_FALLBACK, MODE_MANY_LOST, MODE_LOOKUP_CUT,
                                MODE_LOOKUP_CUT_LOST};
      if (many[f]) begin
        do make_map(f, 70 + $urandom_range(20), 1); while (placeholders_of(f) < 48);
      end else begin
        make_map(f, (mode[f] == MODE_FULL) ? int'(MAX_GRANTS) : $urandom_range(60));
      end
      answered_cycle[f] = -1;

      // Give a cut replay EqD notices and bursts behind its cut
      while (mode[f] == MODE_REPLAY_CUT && eqds[f].size() < 2) make_map(f, 30 + $urandom_range(30));
      cut_after[f] = 1 + $urandom_range(eqds[f].size());
      cut_cycle[f] = -1;
      stall_beat[f] = (mode[f] == MODE_RESTART) ? $urandom_range(1) :
          $urandom_range(entries[f].size() + eqds[f].size());
      stall_delay[f] = 1 +
          $urandom_range((mode[f] inside {MODE_STALL_LOST, MODE_MANY_LOST}) ? 1500 : 200);
      tick_cycle[f] = FIRST_TICK + longint'(f) * FRAME_CYCLES;
      start_cycle[f] = tick_cycle[f] + 2;
      deadline_cycle[f] = start_cycle[f] + DEADLINE;
      next_tick_cycle[f] = tick_cycle[f] + FRAME_CYCLES;
      restart_cycle[f] = -1;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_map: %0d frames, seed %0d", FRAMES, seed);

    for (int f = 0; f < FRAMES; f++) begin
      wait_cycle(tick_cycle[f]);
      frame_tick = 1'b1;
      @(negedge clk);
      frame_tick = 1'b0;
      @(negedge clk);
      build_start = 1'b1;
      build_frame = frame_of(f);
      @(negedge clk);
      build_start = 1'b0;
      fork
        automatic int g = f;
        begin
          send_build(g, build_begin(g));
        end
        send_eqd(g);
      join_none
      if (f % 8 == 7) $display("cycle %0d: %0d frames started", cycle, f + 1);
    end

    // Let the last frame and its replay finish, then check
    wait_cycle(next_tick_cycle[FRAMES-1] + FRAME_CYCLES);
    frame_tick = 1'b1;
    @(negedge clk);
    frame_tick = 1'b0;
    repeat (3000) @(negedge clk);

    $display("checking %0d beats", beats.size());
    check_stream();
    check_bookings();
    run_restart_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * (FIRST_TICK + (FRAMES + 3) * FRAME_CYCLES + 10000 + RESTART_CASES * 8000));
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
