// Placement unit testbench

module tb_plc;
  import elw_pkg::*;

  `include "plc_model.svh"

  localparam int unsigned CHANNEL = 0;
  localparam int unsigned QUEUES_PER_ONU = NUM_QUEUES / NUM_ONUS;
  localparam int unsigned WAIT_LIMIT = 200_000;

  logic clk;
  logic rst_n;

  config_t config_active;
  config_t config_shadow;
  onu_entry_t onu_active[NUM_ONUS];
  onu_entry_t onu_shadow[NUM_ONUS];
  profile_entry_t profile_active[NUM_PROFILES];
  profile_entry_t profile_shadow[NUM_PROFILES];
  logic check_start;
  frame_t check_frame;
  logic check_done;
  commit_status_e check_status;
  logic commit_accepted;
  frame_t commit_frame;
  logic commit_swap;
  logic fixed_valid;
  logic fixed_ready;
  queue_t fixed_queue;
  len_t fixed_length;
  logic fixed_done;
  logic build_start;
  frame_t build_frame;
  logic timeline_restart;
  logic slices_valid;
  frame_slices_t slices_prev;
  frame_slices_t slices_this;
  frame_slices_t slices_next;
  logic [NUM_ONUS-1:0] blocked_onus;
  logic preload_valid;
  logic preload_ready;
  fixed_preload_t preload;
  logic budget_valid;
  channel_budget_t budget;
  logic sweep_valid;
  logic sweep_ready;
  sweep_grant_t sweep;
  logic refund_valid;
  logic refund_ready;
  refund_t refund;
  logic build_valid;
  logic build_ready;
  map_entry_t build_entry;
  logic build_last;
  logic fh_entry_valid;
  fh_entry_t fh_entry;
  table_req_t table_req;
  table_rsp_t table_rsp;
  event_t event_bus;
  logic [15:0] suspended_count;
  logic [RESERVE_W-1:0] reserve;

  elw_plc #(
      .CHANNEL(CHANNEL)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .config_i          (config_active),
      .config_shadow_i   (config_shadow),
      .onu_active_i      (onu_active),
      .onu_shadow_i      (onu_shadow),
      .profile_active_i  (profile_active),
      .profile_shadow_i  (profile_shadow),
      .check_start_i     (check_start),
      .check_frame_i     (check_frame),
      .check_done_o      (check_done),
      .check_status_o    (check_status),
      .commit_accepted_i (commit_accepted),
      .commit_frame_i    (commit_frame),
      .commit_swap_i     (commit_swap),
      .fixed_valid_o     (fixed_valid),
      .fixed_ready_i     (fixed_ready),
      .fixed_queue_o     (fixed_queue),
      .fixed_length_o    (fixed_length),
      .fixed_done_o      (fixed_done),
      .build_start_i     (build_start),
      .build_frame_i     (build_frame),
      .timeline_restart_i(timeline_restart),
      .slices_valid_i    (slices_valid),
      .slices_prev_i     (slices_prev),
      .slices_this_i     (slices_this),
      .slices_next_i     (slices_next),
      .blocked_onus_i    (blocked_onus),
      .preload_valid_o   (preload_valid),
      .preload_ready_i   (preload_ready),
      .preload_o         (preload),
      .budget_valid_o    (budget_valid),
      .budget_o          (budget),
      .sweep_valid_i     (sweep_valid),
      .sweep_ready_o     (sweep_ready),
      .sweep_i           (sweep),
      .refund_valid_o    (refund_valid),
      .refund_ready_i    (refund_ready),
      .refund_o          (refund),
      .build_valid_o     (build_valid),
      .build_ready_i     (build_ready),
      .build_o           (build_entry),
      .build_last_o      (build_last),
      .fh_entry_valid_o  (fh_entry_valid),
      .fh_entry_o        (fh_entry),
      .table_req_i       (table_req),
      .table_rsp_o       (table_rsp),
      .event_o           (event_bus),
      .suspended_count_o (suspended_count),
      .periodic_reserve_o(reserve)
  );

  // ---------------------------------------------------------------------------
  // Clock, score and random helpers
  // ---------------------------------------------------------------------------

  // Take reset before the first clock edge, so no flop is sampled with its random start value
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    #3 forever #1 clk = !clk;
  end

  int passed = 0;
  int failed = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void score(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0s (cycle %0d)", what, cycle);
    end
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  plc_model model;

  // Ready percentages of the sinks
  int preload_ready_pct = 70;
  int build_ready_pct = 70;
  int refund_ready_pct = 70;
  int sweep_valid_pct = 80;
  int fixed_ready_pct = 60;

  // ---------------------------------------------------------------------------
  // Sinks and monitors
  // ---------------------------------------------------------------------------

  fixed_preload_t seen_preloads[$];
  map_entry_t seen_records[$];
  int seen_last = 0;
  refund_t seen_refunds[$];
  event_t seen_events[$];
  fh_entry_t seen_fh[$];
  logic [QUEUE_W+LEN_W-1:0] seen_fixed[$];
  channel_budget_t seen_budget;
  int seen_budgets = 0;
  int budget_cycle = 0;
  int last_record_cycle = 0;

  always @(negedge clk) begin
    preload_ready <= chance(preload_ready_pct);
    build_ready   <= chance(build_ready_pct);
    refund_ready  <= chance(refund_ready_pct);
    fixed_ready   <= chance(fixed_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (preload_valid && preload_ready) seen_preloads.push_back(preload);
      if (budget_valid) begin
        seen_budget = budget;
        seen_budgets++;
        budget_cycle = cycle;
      end
      if (build_valid && build_ready) begin
        if (build_last) begin
          score(build_entry == '0, "terminator beat carries no record");
          seen_last++;
          last_record_cycle = cycle;
        end else begin
          seen_records.push_back(build_entry);
        end
      end
      if (refund_valid && refund_ready) seen_refunds.push_back(refund);
      if (event_bus.valid) seen_events.push_back(event_bus);
      if (fh_entry_valid) seen_fh.push_back(fh_entry);
      if (fixed_valid && fixed_ready) seen_fixed.push_back({fixed_queue, fixed_length});
    end
  end

  function automatic void clear_seen();
    seen_preloads.delete();
    seen_records.delete();
    seen_refunds.delete();
    seen_events.delete();
    seen_budgets = 0;
    seen_last = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration and tables
  // ---------------------------------------------------------------------------

  bit swap_pending = 0;
  bit use_override = 0;
  bit refunds_any_order = 0;
  sweep_rec_t sweep_override[$];
  int want_max = 600;
  int window_offset;
  int window_length;
  int window_rate;
  int crossing_pct = 25;
  int multi_frame_pct = 10;
  int frame_end_pct = 10;
  int table_head_pct = 15;
  int early_pct = 50;
  int shadow_change_pct = 30;
  int exact_end_pct = 50;
  bit [NUM_ONUS-1:0] blocked_plan[int unsigned];

  // Quiet windows on the absolute timeline by opening frame, planned in frame order so that they
  // never overlap
  window_t window_plan[int unsigned];
  bit window_planned = 0;
  int unsigned plan_first;
  int unsigned plan_last;
  longint window_busy_until;

  function automatic void forget_windows();
    window_plan.delete();
    window_planned = 0;
  endfunction

  // Choose a multi-frame, a crossing, a frame-end or an in-frame length, opening at the window
  // offset. A frame-end window stops at word 48,600 or up to 40 words short of it.
  function automatic window_t random_window();
    window_t w = '0;
    int kind = rand_range(0, 99);
    int length;
    if (kind >= 100 - frame_end_pct) begin
      length = WORDS_PER_FRAME - window_offset - (chance(exact_end_pct) ? 0 : rand_range(1, 40));
    end else if (kind < multi_frame_pct) begin
      length = rand_range(WORDS_PER_FRAME - window_offset + 1, MAX_WINDOW_WORDS);
    end else if (kind < multi_frame_pct + crossing_pct) begin
      length = rand_range(WORDS_PER_FRAME - window_offset + 1, 2 * WORDS_PER_FRAME - window_offset);
    end else begin
      length = rand_range(1, window_length);
    end
    w.valid = 1;
    w.discovery = chance(50);
    w.onu = w.discovery ? '0 : onu_t'($urandom);
    w.start = word_t'(window_offset);
    w.length = window_len_t'(length);
    return w;
  endfunction

  // Plan every frame up to f, starting afresh a few frames back when f lies outside the plan
  function automatic void plan_windows(int unsigned f);
    if (!window_planned || f + 8 < plan_first || f > plan_last + 64) begin
      window_plan.delete();
      window_planned = 1;
      plan_first = f - 8;
      plan_last = f - 9;
      window_busy_until = 0;
    end
    while (plan_last < f) begin
      longint opens;
      plan_last++;
      opens = longint'(plan_last) * WORDS_PER_FRAME + window_offset;
      window_plan[plan_last] = '0;
      if (window_length != 0 && opens >= window_busy_until && chance(window_rate)) begin
        window_plan[plan_last] = random_window();
        window_busy_until = opens + longint'(window_plan[plan_last].length);
      end
    end
  endfunction

  // Cut the planned windows into the slices of frame g
  function automatic frame_slices_t slices_of(int unsigned g);
    frame_slices_t s = '0;
    longint base = longint'(g) * WORDS_PER_FRAME;
    plan_windows(g + 1);
    for (int unsigned p = g - 6; p <= g; p++) begin
      if (window_plan.exists(p) && window_plan[p].valid) begin
        longint opens = longint'(p) * WORDS_PER_FRAME + window_plan[p].start;
        longint ends = opens + longint'(window_plan[p].length);
        longint stop = (ends - base > WORDS_PER_FRAME) ? WORDS_PER_FRAME : ends - base;
        if (p == g) begin
          s.open = window_plan[p];
          s.open_end = word_t'(stop);
        end else if (ends > base) begin
          s.tail_end = word_t'(stop);
        end
      end
    end
    return s;
  endfunction

  function automatic void random_profiles(bit wide);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      profile_active[p] = '0;
      profile_active[p].guard = wide ? 8'(rand_range(1, 255)) : 8'(rand_range(1, 48));
      profile_active[p].preamble = wide ? 8'(rand_range(1, 255)) : 8'(rand_range(1, 48));
      profile_active[p].delimiter = 4'(rand_range(1, wide ? 15 : 8));
      profile_shadow[p] = profile_active[p];
      model.profile[p] = profile_active[p];
    end
  endfunction

  function automatic void random_onus(int active_pct, int channel_pct);
    for (int o = 0; o < NUM_ONUS; o++) begin
      onu_active[o].active = chance(active_pct);
      onu_active[o].channels = {chance(50), chance(channel_pct)};
      onu_active[o].profile = profile_t'($urandom);
      onu_shadow[o] = onu_active[o];
      model.onu[o] = onu_active[o];
    end
  endfunction

  function automatic void set_margin(int m);
    config_active.drift_margin = MARGIN_W'(m);
    config_shadow.drift_margin = MARGIN_W'(m);
    model.margin = m;
  endfunction

  // Set the window position and the longest in-frame window, and forget the planned windows
  function automatic void set_discovery(bit enable, int offset, int length);
    window_offset = offset;
    window_length = length;
    config_shadow.discovery_enable = enable;
    config_shadow.discovery_offset = word_t'(offset);
    config_shadow.discovery_length = window_len_t'(length);
    config_active.discovery_enable = enable;
    config_active.discovery_offset = word_t'(offset);
    config_active.discovery_length = window_len_t'(length);
    forget_windows();
  endfunction

  // Plan blocked ONUs once per frame, as the ranging unit would
  function automatic bit [NUM_ONUS-1:0] plan_blocked(int unsigned f, int per_mille);
    if (!blocked_plan.exists(f)) begin
      bit [NUM_ONUS-1:0] b = '0;
      for (int o = 0; o < NUM_ONUS; o++) b[o] = (int'($urandom % 1000) < per_mille);
      blocked_plan[f] = b;
    end
    return blocked_plan[f];
  endfunction

  // Build a table that the commit checks accept, sorted and without clashes. Entries may lie under
  // windows, where placement suspends them.
  function automatic void random_table(output periodic_entry_t t[PERIODIC_ENTRIES], input int count,
                                       input int max_length, input int max_log2,
                                       input int fronthaul_pct, input int head_pct);
    periodic_entry_t keep[PERIODIC_ENTRIES];
    periodic_entry_t accepted[$];
    onu_entry_t keep_onu[NUM_ONUS];
    profile_entry_t keep_profile[NUM_PROFILES];
    keep = model.periodic;
    keep_onu = model.onu;
    keep_profile = model.profile;
    model.onu = onu_shadow;
    model.profile = profile_shadow;
    for (int attempt = 0; attempt < count * 20 && accepted.size() < count; attempt++) begin
      periodic_entry_t e = '0;
      int place = rand_range(0, 99);
      bit ok = 1;
      e.kind = chance(fronthaul_pct) ? PERIODIC_FRONTHAUL : PERIODIC_FIXED;
      e.onu = onu_t'($urandom);
      e.queue = queue_t'(e.onu * QUEUES_PER_ONU + rand_range(0, QUEUES_PER_ONU - 1));
      e.period_log2 = 3'(rand_range(0, max_log2));
      e.phase = 7'($urandom);
      e.length = len_t'(rand_range(1, max_length));
      if (place < head_pct) begin
        e.offset = word_t'(rand_range(0, chance(early_pct) ? 60 : 3000));
      end else if (place < 2 * head_pct) begin
        e.offset = word_t'(rand_range(WORDS_PER_FRAME - 3000, WORDS_PER_FRAME - 1));
      end else begin
        e.offset = word_t'(rand_range(0, WORDS_PER_FRAME - 1));
      end
      if (model.entries_clash(e, e, 1)) ok = 0;
      foreach (accepted[k]) begin
        if (ok && model.entries_clash(e, accepted[k], 0)) ok = 0;
      end
      if (ok) accepted.push_back(e);
    end
    accepted.sort() with (int'(item.offset));
    for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
      t[i] = (i < accepted.size()) ? accepted[i] : '0;
    end
    model.periodic = keep;
    model.onu = keep_onu;
    model.profile = keep_profile;
  endfunction

  // ---------------------------------------------------------------------------
  // Host table bus and commit
  // ---------------------------------------------------------------------------

  task automatic host_access(input bit write, input int index, input int word,
                             input logic [31:0] wdata, output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    table_req.valid = 1;
    table_req.write = write;
    table_req.table_id = TBL_PERIODIC;
    table_req.channel = 1'(CHANNEL);
    table_req.index = 10'(index);
    table_req.word = 2'(word);
    table_req.wdata = wdata;
    do begin
      @(posedge clk);
      waited++;
    end while (!table_rsp.ack && waited < 4096);
    rdata = table_rsp.rdata;
    score(table_rsp.ack, "host access acknowledged within 4096 cycles");
    @(negedge clk);
    table_req = '0;
  endtask

  task automatic write_shadow(input periodic_entry_t t[PERIODIC_ENTRIES]);
    logic [31:0] unused_data;
    for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
      host_access(1, i, 0, t[i][31:0], unused_data);
      host_access(1, i, 1, t[i][63:32], unused_data);
    end
  endtask

  int unsigned check_cycles = 0;
  int unsigned reserve_checks = 0;

  task automatic run_check(output commit_status_e status);
    int waited = 0;
    @(negedge clk);
    seen_fixed.delete();
    check_start = 1;
    @(negedge clk);
    check_start = 0;
    score(!check_done, "check done drops after the start");
    score(!fixed_done, "fixed stream done drops after the start");
    while (!check_done && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    score(check_done, "check finishes");
    check_cycles = waited + 1;
    status = check_status;
    waited = 0;
    while (!fixed_done && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    score(fixed_done, "fixed stream finishes");
  endtask

  // Expect the queue and length of every fixed entry of the shadow table, in table order
  task automatic check_fixed_stream(input periodic_entry_t t[PERIODIC_ENTRIES]);
    logic [QUEUE_W+LEN_W-1:0] expected[$];
    foreach (t[i]) begin
      if (t[i].kind == PERIODIC_FIXED) expected.push_back({t[i].queue, t[i].length});
    end
    score(seen_fixed == expected, $sformatf(
          "fixed stream of %0d entries, expected %0d", seen_fixed.size(), expected.size()));
  endtask

  // Give the model the ONU and profile tables on the ports
  function automatic void mirror_tables();
    model.onu = onu_active;
    model.onu_new = onu_shadow;
    model.profile = profile_active;
    model.profile_new = profile_shadow;
  endfunction

  // Commit server
  periodic_entry_t commit_server_table[PERIODIC_ENTRIES];
  int unsigned commit_server_frame;
  bit commit_server_swap;
  commit_status_e commit_server_status;
  bit commit_server_busy;

  // Hand every commit to one process, for the reason given at the build server
  task automatic commit_table(input periodic_entry_t t[PERIODIC_ENTRIES], input int unsigned e,
                              input bit swap, output commit_status_e status);
    commit_server_table = t;
    commit_server_frame = e;
    commit_server_swap  = swap;
    commit_server_busy  = 1'b1;
    wait (!commit_server_busy);
    status = commit_server_status;
  endtask

  initial begin
    commit_server_busy = 1'b0;
    forever begin
      wait (commit_server_busy);
      check_and_accept(commit_server_table, commit_server_frame, commit_server_swap,
                       commit_server_status);
      commit_server_busy = 1'b0;
    end
  end

  // Check the shadow table for effective frame e against the model, and accept it when it passes
  task automatic check_and_accept(input periodic_entry_t t[PERIODIC_ENTRIES], input int unsigned e,
                                  input bit swap, output commit_status_e status);
    commit_status_e expected;
    write_shadow(t);
    mirror_tables();
    check_frame = e;
    expected = model.check(t, e);
    run_check(status);
    score(status == expected, $sformatf(
          "commit check status %0s, model %0s", status.name(), expected.name()));
    check_fixed_stream(t);
    if (status == COMMIT_OK) begin
      wait_cycles(3);
      score(longint'(reserve) == model.frame_reserve(t), $sformatf(
            "frame reserve %0d, model %0d", reserve, model.frame_reserve(t)));
      reserve_checks++;
    end
    if (swap && status == COMMIT_OK) begin
      swap_pending = 1;
      commit_accepted = 1;
      commit_frame = e;
      model.periodic_new = t;
      model.accepted = 1;
      model.commit_frame = e;
    end
  endtask

  // Raise the swap for one cycle from this falling edge, the new ONU and profile tables with it
  task automatic start_swap();
    @(negedge clk);
    commit_swap = 1;
    commit_accepted = 0;
    onu_active = onu_shadow;
    profile_active = profile_shadow;
    model.swap();
    swap_pending = 0;
    seen_fh.delete();
  endtask

  // Swap on its own, with no build following
  task automatic swap_now();
    if (swap_pending) begin
      start_swap();
      @(negedge clk);
      commit_swap = 0;
    end
  endtask

  // Stream server
  bit stream_server_busy;

  // Hand every stream check to one process, for the reason given at the build server
  task automatic check_fh_stream();
    stream_server_busy = 1'b1;
    wait (!stream_server_busy);
  endtask

  initial begin
    stream_server_busy = 1'b0;
    forever begin
      wait (stream_server_busy);
      expect_fh_stream();
      stream_server_busy = 1'b0;
    end
  end

  // The cooperative path gets every fronthaul entry of the new table with the head of its ONU's
  // profile, or one empty last beat
  task automatic expect_fh_stream();
    fh_entry_t expected[$];
    int waited = 0;
    for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
      if (model.periodic[i].kind == PERIODIC_FRONTHAUL) begin
        profile_t p = model.onu[model.periodic[i].onu].profile;
        expected.push_back('{last: 1'b0, index: entry_index_t'(i), entry: model.periodic[i],
                           head: 10'(model.pre(p) - model.margin)});
      end
    end
    if (expected.size() == 0) begin
      expected.push_back('{last: 1'b1, index: '0, entry: '0, head: '0});
    end else begin
      expected[$].last = 1;
    end
    while ((seen_fh.size() < expected.size()) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    score(seen_fh == expected, $sformatf("fronthaul stream of %0d beats", expected.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Builds
  // ---------------------------------------------------------------------------

  int forced_pct = 0;
  int sweep_fill_pct = 95;
  int blocked_per_mille = 10;
  int measure = 0;
  int cycles_reserve = 0;
  int cycles_sweep = 0;
  int cycles_place = 0;
  int sweep_end_cycle = 0;
  int build_count = 0;
  int new_head_builds = 0;
  int tail_refusals = 0;
  int refund_builds = 0;
  int split_records = 0;
  int appended_records = 0;
  int boundary_builds = 0;
  int tail_builds = 0;
  int tail_slice_builds = 0;
  int long_window_builds = 0;
  int next_tail_builds = 0;
  int suspend_count = 0;
  int last_sweep_beats = 0;
  int last_start_cycle = 0;

  // Grant like the allocator: overhead once per ONU, one slot per queue
  function automatic void make_sweep(output sweep_rec_t s[$], input channel_budget_t b,
                                     input bit forced, input bit [NUM_ONUS-1:0] blocked);
    int capacity = b.capacity;
    int slots = b.slots;
    s.delete();
    for (int o = 0; o < NUM_ONUS; o++) begin
      bit opened = 0;
      if (!onu_active[o].active || !onu_active[o].channels[CHANNEL] || blocked[o]) continue;
      if (!chance(sweep_fill_pct)) continue;
      for (int k = 0; k < QUEUES_PER_ONU; k++) begin
        int want;
        int cost;
        int words;
        if (!chance(60)) continue;
        want = (chance(20) && want_max > 100) ? rand_range(1, 4000) : rand_range(1, want_max);
        cost = opened ? 0 : model.ovh(onu_active[o].profile);
        if (slots < 1) continue;
        if (forced) begin
          words = want;
        end else begin
          if (capacity <= cost) continue;
          words = (want < capacity - cost) ? want : capacity - cost;
          capacity -= words + cost;
        end
        slots--;
        opened = 1;
        s.push_back('{queue: queue_t'(o * QUEUES_PER_ONU + k), onu: onu_t'(o), words: words});
      end
    end
  endfunction

  task automatic drive_sweep(input sweep_rec_t s[$]);
    int k = 0;
    int waited = 0;
    bit hold = 0;
    while (k <= s.size() && waited < WAIT_LIMIT) begin
      @(negedge clk);
      if (k < s.size()) begin
        sweep_valid = hold || chance(sweep_valid_pct);
        sweep = '{
            channel: 1'(CHANNEL),
            queue: s[k].queue,
            onu: s[k].onu,
            words: len_t'(s[k].words),
            last: 1'b0
        };
      end else begin
        sweep_valid = 1;
        sweep = '{channel: 1'(CHANNEL), queue: '0, onu: '0, words: '0, last: 1'b1};
      end
      @(posedge clk);
      if (sweep_valid && sweep_ready) begin
        k++;
        hold = 0;
      end else begin
        hold = sweep_valid;
      end
      waited++;
    end
    sweep_end_cycle = cycle;
    @(negedge clk);
    sweep_valid = 0;
    last_sweep_beats = s.size();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Check the merged map the way the receiver would see it. A window's footprint in T is its
  // opening slice, and its record carries the whole length.
  function automatic void check_invariants(int unsigned t, map_entry_t recs[$], int tail_length,
                                           frame_slices_t slices, int limit);
    int prev_end = (int'(slices.tail_end) > tail_length) ? int'(slices.tail_end) : tail_length;
    int prev_start = -1;
    int windows = 0;
    bit ok_order = 1;
    bit ok_overlap = 1;
    bit ok_window = 1;
    bit ok_limit = 1;
    bit ok_record = 1;
    span_t quiet[$];
    plc_model::slice_spans(slices, 0, quiet);
    foreach (recs[k]) begin
      map_grant_t g = recs[k].grant;
      bit is_window = g.flags.ranging;
      int s = g.start_word;
      int fs = (is_window || !g.flags.first) ? s : s - model.pre(g.profile);
      int fe = is_window ? int'(slices.open_end) : s + int'(g.length) + model.margin;
      if (fs < 0) fs = 0;
      if (is_window) begin
        windows++;
        if (!slices.open.valid || g.start_word != slices.open.start ||
            {g.length_high, g.length} != slices.open.length || g.queue != 0 ||
            g.onu != slices.open.onu || g.flags.discovery != slices.open.discovery) begin
          ok_record = 0;
        end
      end else if (g.length_high != 0) begin
        ok_record = 0;
      end
      if (s <= prev_start) ok_order = 0;
      if (g.flags.first ? (fs < prev_end) : (s + model.margin != prev_end)) begin
        if (ok_overlap) begin
          $display("  overlap at record %0d: start %0d footprint %0d..%0d after end %0d, flags %b",
                   k, s, fs, fe, prev_end, g.flags);
        end
        ok_overlap = 0;
      end
      foreach (quiet[q]) begin
        if (!is_window && plc_model::overlaps(fs, fe, quiet[q].start, quiet[q].stop)) ok_window = 0;
      end
      if (!g.flags.fixed && !g.flags.fronthaul && !is_window && fe > limit) ok_limit = 0;
      prev_end   = fe;
      prev_start = s;
    end
    score(ok_order, $sformatf("frame %0d map in strictly ascending start word", t));
    score(ok_overlap, $sformatf("frame %0d footprints do not overlap", t));
    score(ok_window, $sformatf("frame %0d quiet slices kept empty", t));
    score(ok_record && windows == int'(slices.open.valid), $sformatf(
          "frame %0d one window record for the opening slice, with the whole length", t));
    score(ok_limit, $sformatf("frame %0d dynamic bursts end by the limit", t));
    score(recs.size() <= MAX_GRANTS, $sformatf("frame %0d at most MAX_GRANTS records", t));
  endfunction

  // Build server
  int unsigned build_server_frame;
  bit build_server_busy;

  // Hand every build to one process. Verilator copies a module task into each call site, and
  // with builds called from some 25 places the bench compiled for a quarter of an hour.
  task automatic run_build(input int unsigned t);
    build_server_frame = t;
    build_server_busy  = 1'b1;
    wait (!build_server_busy);
  endtask

  initial begin
    build_server_busy = 1'b0;
    forever begin
      wait (build_server_busy);
      place_build(build_server_frame);
      build_server_busy = 1'b0;
    end
  end

  // Drive one build and check its records against the model
  task automatic place_build(input int unsigned t);
    frame_slices_t prev = slices_of(t - 1);
    frame_slices_t this_frame = slices_of(t);
    frame_slices_t next = slices_of(t + 1);
    bit [NUM_ONUS-1:0] blocked = plan_blocked(t, blocked_per_mille);
    bit forced = chance(forced_pct);
    sweep_rec_t s[$];
    int waited = 0;
    int start_cycle;
    int tail_length;
    queue_t drop_events[$];
    queue_t suspend_events[$];
    queue_t refund_events[$];
    queue_t refund_queues[$];
    logic [15:0] count_before = suspended_count;
    int expected_count;

    // Swap one cycle before the build starts, as at a frame tick, at any build but that of E - 1
    if (swap_pending && (t + 1 != model.commit_frame)) start_swap();
    mirror_tables();
    if (model.accepted && t + 1 == model.commit_frame) new_head_builds++;
    tail_length = (model.have_tail && model.tail_frame + 1 == t &&
                   model.tail_end > WORDS_PER_FRAME) ? model.tail_end - WORDS_PER_FRAME : 0;
    model.reserve(t, prev, this_frame, next, blocked);
    clear_seen();

    // Start the build and hand over its slices a few cycles later
    @(negedge clk);
    commit_swap = 0;
    build_start = 1;
    build_frame = t;
    blocked_onus = blocked;
    start_cycle = cycle;
    last_start_cycle = cycle;
    @(negedge clk);
    build_start = 0;
    fork
      begin
        wait_cycles(rand_range(0, 12));
        slices_valid = 1;
        slices_prev  = prev;
        slices_this  = this_frame;
        slices_next  = next;
        @(negedge clk);
        slices_valid = 0;
      end
    join_none

    while (seen_budgets == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (measure) cycles_reserve = budget_cycle - start_cycle;
    score(seen_budgets == 1, $sformatf("frame %0d budget arrives once", t));
    score(seen_budget == model.budget, $sformatf(
          "frame %0d budget %0d/%0d, model %0d/%0d",
          t,
          seen_budget.capacity,
          seen_budget.slots,
          model.budget.capacity,
          model.budget.slots
          ));
    score(seen_preloads == model.preloads, $sformatf(
          "frame %0d fixed preload of %0d entries", t, model.preloads.size()));

    // Sweep and place
    if (use_override) begin
      s = sweep_override;
    end else begin
      make_sweep(s, model.budget, forced, blocked);
    end
    model.place(s);
    drive_sweep(s);
    if (measure) cycles_sweep = sweep_end_cycle - budget_cycle;
    waited = 0;
    while (seen_last == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (measure) cycles_place = last_record_cycle - sweep_end_cycle;
    waited = 0;
    while (seen_refunds.size() < model.refunds.size() && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(4);

    score(seen_last == 1, $sformatf("frame %0d map ends with one terminator", t));
    score(seen_records.size() == model.records.size(), $sformatf(
          "frame %0d map of %0d records, model %0d", t, seen_records.size(), model.records.size()));
    begin
      bit same = (seen_records.size() == model.records.size());
      foreach (seen_records[k]) begin
        if (same && seen_records[k] != model.records[k]) begin
          same = 0;
          $display("  record %0d: rtl queue %0d onu %0d start %0d length %0d flags %b", k,
                   seen_records[k].grant.queue, seen_records[k].grant.onu,
                   seen_records[k].grant.start_word, seen_records[k].grant.length,
                   seen_records[k].grant.flags);
          $display("  record %0d: model queue %0d onu %0d start %0d length %0d flags %b", k,
                   model.records[k].grant.queue, model.records[k].grant.onu,
                   model.records[k].grant.start_word, model.records[k].grant.length,
                   model.records[k].grant.flags);
        end
      end
      score(same, $sformatf("frame %0d every merged record matches the model", t));
    end
    if (refunds_any_order) begin
      refund_t expected_refunds[$] = model.refunds;
      seen_refunds.sort() with (item.queue);
      expected_refunds.sort() with (item.queue);
      score(seen_refunds == expected_refunds, $sformatf(
            "frame %0d refunds %0d in any order, model %0d",
            t,
            seen_refunds.size(),
            model.refunds.size()
            ));
    end else begin
      score(seen_refunds == model.refunds, $sformatf(
            "frame %0d refunds %0d, model %0d", t, seen_refunds.size(), model.refunds.size()));
    end

    foreach (seen_events[k]) begin
      score(seen_events[k].frame == rframe_t'(t), "event carries the low bits of the frame");
      if (seen_events[k].event_type == EVT_FIXED_DROPPED) begin
        drop_events.push_back(queue_t'(seen_events[k].id));
      end else if (seen_events[k].event_type == EVT_ITEM_SUSPENDED) begin
        suspend_events.push_back(queue_t'(seen_events[k].id));
        score(seen_events[k].data == EVENT_DATA_W'(CHANNEL), "suspension event names the channel");
      end else if (seen_events[k].event_type == EVT_GRANT_REFUNDED) begin
        refund_events.push_back(queue_t'(seen_events[k].id));
      end else begin
        score(0, "unexpected event type");
      end
    end
    foreach (model.refunds[k]) refund_queues.push_back(model.refunds[k].queue);
    if (refunds_any_order) begin
      refund_events.sort();
      refund_queues.sort();
    end
    score(drop_events == model.drops, $sformatf("frame %0d fixed-dropped events", t));
    score(suspend_events == model.suspends, $sformatf(
          "frame %0d suspension events %0d, model %0d",
          t,
          suspend_events.size(),
          model.suspends.size()
          ));
    expected_count = int'(count_before) + model.suspends.size();
    if (expected_count > 65535) expected_count = 65535;
    score(int'(suspended_count) == expected_count, $sformatf(
          "frame %0d suspended count %0d, expected %0d", t, suspended_count, expected_count));
    score(refund_events == refund_queues, $sformatf("frame %0d refund events", t));
    check_invariants(t, seen_records, tail_length, this_frame, model.limit);
    if (!forced && !use_override) begin
      score(model.refunds.size() == 0, $sformatf(
            "frame %0d sweep inside the budget is placed whole", t));
    end

    // Count what the build exercised
    build_count++;
    if (model.refunds.size() != 0) refund_builds++;
    if (model.appended_count != 0) appended_records += model.appended_count;
    if (tail_length != 0) tail_builds++;
    if (this_frame.tail_end != 0) tail_slice_builds++;
    if (this_frame.open.valid && this_frame.open.length > WORDS_PER_FRAME) long_window_builds++;
    if (next.tail_end != 0) next_tail_builds++;
    suspend_count += model.suspends.size();
    if (model.tail_end > WORDS_PER_FRAME) boundary_builds++;
    foreach (s[k]) begin
      int pieces = 0;
      foreach (model.records[r]) begin
        if (model.records[r].grant.queue == s[k].queue && !model.records[r].grant.flags.fixed &&
            !model.records[r].grant.flags.fronthaul && !model.records[r].grant.flags.ranging) begin
          pieces++;
        end
      end
      if (pieces > 1) split_records += pieces - 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    rst_n = 0;
    wait_cycles(5);
    rst_n = 1;
    model.have_tail = 0;
    model.accepted = 0;
    commit_accepted = 0;
    swap_pending = 0;
    foreach (model.periodic[i]) model.periodic[i] = '0;
  endtask

  task automatic clear_after_reset();
    logic [31:0] data;
    bit zero = 1;
    $display("test: table reads back empty after reset, first access right after reset");
    reset_dut();
    host_access(0, 5, 1, '0, data);
    if (data != 0) zero = 0;
    for (int i = 0; i < PERIODIC_ENTRIES; i += 17) begin
      host_access(0, i, 0, '0, data);
      if (data != 0) zero = 0;
    end
    score(zero, "periodic table empty after reset");
  endtask

  // Write all ones to both words of an entry and read its reserved bits, [1:0] of word 1, as 0
  task automatic reserved_readback();
    logic [31:0] low;
    logic [31:0] high;
    $display("test: reserved bits of a periodic entry read as 0");
    host_access(1, 9, 0, 32'hFFFF_FFFF, low);
    host_access(1, 9, 1, 32'hFFFF_FFFF, high);
    host_access(0, 9, 0, '0, low);
    host_access(0, 9, 1, '0, high);
    score(low == 32'hFFFF_FFFF, $sformatf("periodic word 0 reads %08h, expected ffffffff", low));
    score(high == 32'hFFFF_FFFC, $sformatf("periodic word 1 reads %08h, expected fffffffc", high));
    host_access(1, 9, 0, '0, low);
    host_access(1, 9, 1, '0, high);
  endtask

  task automatic host_readback();
    periodic_entry_t t[PERIODIC_ENTRIES];
    logic [31:0] low;
    logic [31:0] high;
    bit same = 1;
    $display("test: host writes and reads back the shadow table");
    random_table(t, 40, 900, 3, 30, 10);
    write_shadow(t);
    for (int i = 0; i < PERIODIC_ENTRIES; i += 3) begin
      host_access(0, i, 0, '0, low);
      host_access(0, i, 1, '0, high);
      if ({high, low} != t[i]) same = 0;
    end
    score(same, "shadow table reads back what was written");
  endtask

  // Move some ONUs to other profiles and lengthen one preamble in the shadow tables, so that a
  // commit also changes footprints
  function automatic void vary_shadow_tables();
    profile_t p = profile_t'($urandom);
    for (int o = 0; o < NUM_ONUS; o++) begin
      if (chance(10)) onu_shadow[o].profile = profile_t'($urandom);
    end
    if (profile_shadow[p].preamble < 8'd200) begin
      profile_shadow[p].preamble = profile_shadow[p].preamble + 8'(rand_range(1, 40));
    end
    mirror_tables();
  endfunction

  // Random builds over consecutive frames with commits in between
  task automatic random_builds(int builds, int unsigned first_frame, int table_entries,
                               int max_length, int commit_pct);
    int unsigned t = first_frame;
    for (int b = 0; b < builds; b++) begin
      bit swapped = swap_pending;

      // Sometimes the swap comes alone and the build later, while the copy-back runs
      if (swapped && chance(20)) begin
        swap_now();
        wait_cycles(rand_range(0, 200));
      end

      // Accept a commit for the next frame, so this build takes the head of E from the new
      // table. The first build of a run swaps at once.
      if (!swapped && (b == 0 || (b + 1 < builds && chance(commit_pct)))) begin
        if (b != 0 && chance(shadow_change_pct)) vary_shadow_tables();
        for (int attempt = 0; attempt < 5 && !swap_pending; attempt++) begin
          periodic_entry_t next_table[PERIODIC_ENTRIES];
          commit_status_e  status;
          random_table(next_table, rand_range(table_entries / 4, table_entries), max_length, chance(
                       30) ? 7 : 2, 30, table_head_pct);
          commit_table(next_table, (b == 0) ? t : t + 1, 1, status);
          if (status == COMMIT_CARRIED_TAIL) tail_refusals++;
          if (b != 0) break;
        end
        swapped = (b == 0) && swap_pending;
      end

      run_build(t);
      if (swapped) check_fh_stream();
      t = chance(10) ? t + 2 : t + 1;
      if (b % 20 == 19) begin
        $display("  %0d builds, %0d passed, %0d failed", b + 1, passed, failed);
      end
    end
  endtask

  // Commit checks, each failure code and a pass
  task automatic commit_checks();
    periodic_entry_t t[PERIODIC_ENTRIES];
    periodic_entry_t good[PERIODIC_ENTRIES];
    commit_status_e status;
    $display("test: commit checks");
    set_discovery(0, 20000, 500);

    // Pass
    foreach (t[i]) t[i] = '0;
    t[0] = '{
        kind: PERIODIC_FIXED,
        queue: 10'd4,
        period_log2: 3'd1,
        phase: 7'd0,
        onu: 8'd1,
        reserved: '0,
        offset: 16'd1000,
        length: 16'd300
    };
    t[1] = '{
        kind: PERIODIC_FRONTHAUL,
        queue: 10'd8,
        period_log2: 3'd1,
        phase: 7'd1,
        onu: 8'd2,
        reserved: '0,
        offset: 16'd1100,
        length: 16'd300
    };
    t[2] = '{
        kind: PERIODIC_FIXED,
        queue: 10'd12,
        period_log2: 3'd2,
        phase: 7'd2,
        onu: 8'd3,
        reserved: '0,
        offset: 16'd5000,
        length: 16'd100
    };
    good = t;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_OK, "commit check passes a clean table");

    // Unsorted, and an unused entry in the middle
    t = good;
    t[1].offset = 16'd900;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_PERIODIC_ORDER, "commit check refuses an unsorted table");
    t = good;
    t[3] = t[2];
    t[2] = '0;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_PERIODIC_ORDER, "commit check refuses a gap in the used entries");

    // Overlap within a frame, with periods 2 and 4 sharing frames, and apart
    t = good;
    t[1].phase = 7'd0;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_PERIODIC_OVERLAP, "commit check refuses entries overlapping in a frame");
    t = good;
    t[1].period_log2 = 3'd2;
    t[1].phase = 7'd2;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_PERIODIC_OVERLAP, "commit check sees shared frames of periods 2 and 4");
    t = good;
    t[1].period_log2 = 3'd2;
    t[1].phase = 7'd3;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_OK, "commit check keeps periods 2 and 4 in different frames");

    // Overlap across the frame boundary, and the same entries in frames that do not follow
    foreach (t[i]) t[i] = '0;
    t[0] = '{
        kind: PERIODIC_FIXED,
        queue: 10'd4,
        period_log2: 3'd1,
        phase: 7'd1,
        onu: 8'd1,
        reserved: '0,
        offset: 16'd100,
        length: 16'd200
    };
    t[1] = '{
        kind: PERIODIC_FIXED,
        queue: 10'd8,
        period_log2: 3'd1,
        phase: 7'd0,
        onu: 8'd2,
        reserved: '0,
        offset: 16'd48500,
        length: 16'd400
    };
    commit_table(t, 0, 0, status);
    score(status == COMMIT_PERIODIC_OVERLAP, "commit check refuses an overlap across the boundary");
    t[0].phase = 7'd0;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_OK, "commit check passes a crossing into a frame without the entry");

    // Order wins over overlap
    t = good;
    t[1].phase = 7'd0;
    t[2].offset = 16'd10;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_PERIODIC_ORDER, "order is reported before overlap");

    // Windows are no part of the periodic check, entries under them are suspended when placed
    set_discovery(1, 1050, 100);
    commit_table(good, 0, 0, status);
    score(status == COMMIT_OK, "commit check passes a fixed entry under the discovery window");
    set_discovery(1, 48550, 291600);
    commit_table(good, 0, 0, status);
    score(status == COMMIT_OK, "commit check passes entries under a six-frame window");
    set_discovery(0, 20000, 500);
  endtask

  // Give one periodic entry of ONU 1, whose profile has ovh 38 at a drift margin of 2
  function automatic periodic_entry_t reserve_entry(int period_log2, int phase, int offset,
                                                    int length);
    return
    '{
        kind: PERIODIC_FIXED,
        queue: 10'd4,
        period_log2: 3'(period_log2),
        phase: 7'(phase),
        onu: 8'd1,
        reserved: '0,
        offset: 16'(offset),
        length: 16'(length)
    }
    ;
  endfunction

  task automatic reserve_expect(input periodic_entry_t t[PERIODIC_ENTRIES], input int expected,
                                input string what);
    commit_status_e status;
    commit_table(t, 0, 0, status);
    score(status == COMMIT_OK && int'(reserve) == expected, $sformatf(
          "%s: status %0s, reserve %0d, expected %0d", what, status.name(), reserve, expected));
  endtask

  // Frame reserve: per-frame footprint sums, the carried tail and the early lead
  task automatic reserve_cases();
    periodic_entry_t t[PERIODIC_ENTRIES];
    profile_entry_t keep_profiles[NUM_PROFILES];
    onu_entry_t keep_onus[NUM_ONUS];
    $display("test: frame reserve of the window capacity check");
    keep_profiles = profile_shadow;
    keep_onus = onu_shadow;
    set_margin(2);
    foreach (profile_shadow[p]) profile_shadow[p] = '0;
    profile_shadow[0].guard = 8'd10;
    profile_shadow[0].preamble = 8'd20;
    profile_shadow[0].delimiter = 4'd4;
    onu_shadow[1].profile = '0;
    foreach (t[i]) t[i] = '0;

    // An empty table leaves MAX_SPAN, and one entry adds length + ovh + O
    reserve_expect(t, MAX_SPAN, "empty table");
    t[0] = reserve_entry(0, 0, 1000, 300);
    reserve_expect(t, MAX_SPAN + 376, "one entry in every frame");

    // Frame 0 of 4 holds A and B, frame 1 holds C alone, so the largest frame moves with C
    t[0] = reserve_entry(2, 0, 1000, 300);
    t[1] = reserve_entry(1, 0, 2000, 500);
    t[2] = reserve_entry(1, 1, 3000, 1000);
    reserve_expect(t, MAX_SPAN + 1076, "frame of C above frame of A and B");
    t[2].length = 16'd400;
    reserve_expect(t, MAX_SPAN + 952, "frame of A and B above frame of C");
    t[0].phase = 7'd1;
    reserve_expect(t, MAX_SPAN + 852, "A moved to the frame of C");

    // A tail up to MAX_SPAN past the frame end adds nothing, one word more adds one
    foreach (t[i]) t[i] = '0;
    t[0] = reserve_entry(0, 0, 48000, 8790);
    reserve_expect(t, MAX_SPAN + 8866, "overshoot of exactly MAX_SPAN");
    t[0].length = 16'd8791;
    reserve_expect(t, MAX_SPAN + 1 + 8867, "overshoot one word past MAX_SPAN");

    // An entry whose footprint starts before word 0 adds its lead
    t[0] = reserve_entry(0, 0, 36, 100);
    reserve_expect(t, MAX_SPAN + 176, "footprint starting at word 0");
    t[0].offset = 16'd30;
    reserve_expect(t, MAX_SPAN + 6 + 176, "footprint starting 6 words early");

    // The largest ovh of the four profiles is O, even for a profile no ONU uses
    profile_shadow[3].guard = 8'd50;
    reserve_expect(t, MAX_SPAN + 6 + 100 + 38 + 54, "O from an unused profile");

    profile_shadow = keep_profiles;
    onu_shadow = keep_onus;
    set_margin(2);
  endtask

  // Fill every gap of a build up to its limit with one large request
  function automatic void fill_to_limit();
    sweep_override = '{'{queue: 10'd20, onu: 8'd5, words: 60000}};
    use_override   = 1;
  endfunction

  // Make the table of old entries the active one, then give profile 3 of the shadow tables pre 53
  // against 23 in the active ones
  task automatic tail_setup(input periodic_entry_t old_table[PERIODIC_ENTRIES],
                            input int unsigned f);
    commit_status_e status;
    uniform_setup();
    commit_table(old_table, f, 1, status);
    score(status == COMMIT_OK, "old table accepted");
    run_build(f);
    check_fh_stream();
    profile_shadow[3].preamble = 8'd40;
  endtask

  // Build E - 1 with every gap filled, then E, and give back the limit of E - 1
  task automatic run_commit_frames(input int unsigned e, output int last_limit);
    fill_to_limit();
    run_build(e - 1);
    use_override = 0;
    last_limit   = model.limit;
    run_build(e);
    check_fh_stream();
  endtask

  // The build of E - 1 takes the head of E from the new tables: a new entry at the start of E, then
  // an old head entry that the new table removes
  task automatic commit_head_cases();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    int unsigned f = 9100;
    $display("test: head of E from the new tables in the build of E - 1");
    foreach (t[i]) t[i] = '0;
    t[0] = entry_at(PERIODIC_FIXED, 9, 0, 20000, 100);
    tail_setup(t, f);
    score(model.limit == WORDS_PER_FRAME + MAX_SPAN, "old table leaves the head at MAX_SPAN");

    // ONU 11 has profile 3, so the new entry's footprint starts at 200 - 53
    t[0] = entry_at(PERIODIC_FIXED, 11, 0, 200, 100);
    t[1] = entry_at(PERIODIC_FIXED, 9, 0, 20000, 100);
    commit_table(t, f + 2, 1, status);
    score(status == COMMIT_OK, "new head entry accepted");
    fill_to_limit();
    run_build(f + 1);
    use_override = 0;
    score(model.limit == WORDS_PER_FRAME + 147, "build of E - 1 ends at the new head entry");
    score(model.tail_end == WORDS_PER_FRAME + 147, "gaps of E - 1 filled up to the new head entry");
    run_build(f + 2);
    check_fh_stream();
    score(
        model.records.size() > 0 && model.records[0].grant.start_word == 200 &&
              model.records[0].grant.flags.fixed,
        "new head entry placed first in E");

    // Remove the head entry, so the build of E - 1 runs to MAX_SPAN into E
    t[0] = t[1];
    t[1] = '0;
    commit_table(t, f + 4, 1, status);
    score(status == COMMIT_OK, "removal of the head entry accepted");
    fill_to_limit();
    run_build(f + 3);
    use_override = 0;
    score(model.limit == WORDS_PER_FRAME + MAX_SPAN,
          "build of E - 1 ignores the removed head entry");
    score(model.tail_end > WORDS_PER_FRAME + 147, "gaps of E - 1 run past the removed head entry");
    run_build(f + 4);
    check_fh_stream();
    random_setup();
  endtask

  // The commit check compares the new entries of E with the old entries of E - 1, each passing and
  // failing at the boundary word. Profile 3 has pre 53 in the new tables and 23 in the old ones.
  task automatic carried_tail_check();
    periodic_entry_t old_table[PERIODIC_ENTRIES];
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    int unsigned f = 9200;
    int last_limit;
    $display("test: carried tail commit check");

    // Old entry of even frames with footprint end 601 in the next frame, new entry of ONU 11
    foreach (old_table[i]) old_table[i] = '0;
    old_table[0] = entry_at(PERIODIC_FIXED, 10, 1, 48000, 1200);
    tail_setup(old_table, f);
    foreach (t[i]) t[i] = '0;
    t[0] = entry_at(PERIODIC_FIXED, 11, 0, 653, 100);
    commit_table(t, f + 3, 0, status);
    score(status == COMMIT_CARRIED_TAIL, "new footprint one word inside the old tail is refused");
    commit_table(t, f + 4, 0, status);
    score(status == COMMIT_OK, "old entry absent from E - 1 is not compared");
    t[0].offset = 16'd654;
    commit_table(t, f + 3, 1, status);
    score(status == COMMIT_OK, "new footprint starting on the old tail end passes");
    run_commit_frames(f + 3, last_limit);
    score(last_limit == WORDS_PER_FRAME + 601 && model.records[0].grant.start_word == 654,
          "tail of E - 1 and new entry of E meet at word 601");

    // New entry at word 5 starts at word 48,552 of E - 1, old entry ends there or one word later
    old_table[0] = entry_at(PERIODIC_FIXED, 10, 0, 48000, 552);
    tail_setup(old_table, f + 10);
    t[0] = entry_at(PERIODIC_FIXED, 11, 0, 5, 100);
    commit_table(t, f + 12, 0, status);
    score(status == COMMIT_CARRIED_TAIL, "new footprint from E - 1 over the old entry is refused");
    old_table[0].length = 16'd551;
    tail_setup(old_table, f + 20);
    commit_table(t, f + 22, 1, status);
    score(status == COMMIT_OK, "new footprint from E - 1 ending on the old entry passes");
    run_commit_frames(f + 22, last_limit);
    score(last_limit == WORDS_PER_FRAME - 48 && model.records[0].grant.start_word == 5,
          "old entry of E - 1 ends the build where the new entry of E starts");
    random_setup();
  endtask

  // A host read during a long check is served and the check still completes
  task automatic read_during_check();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e expected;
    logic [31:0] low;
    logic [31:0] high;
    int waited = 0;
    $display("test: host read during a full-table check");
    random_table(t, 128, 150, 0, 20, 0);
    write_shadow(t);
    mirror_tables();
    expected = model.check(t, check_frame);
    @(negedge clk);
    check_start = 1;
    @(negedge clk);
    check_start = 0;
    wait_cycles(3000);
    host_access(0, 77, 0, '0, low);
    host_access(0, 77, 1, '0, high);
    score({high, low} == t[77], "read during the check returns the shadow entry");
    score(!check_done, "check still running after the read");
    while (!check_done && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    $display("  full-table check took about %0d cycles", waited + 3000 + 20);
    score(check_status == expected, $sformatf("full-table check status %0s", check_status.name()));
  endtask

  // A check that runs through a build shares the active bank with the build's walk and scan
  task automatic check_during_build();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    $display("test: full-table check during a build");
    random_table(t, 128, 150, 0, 20, 0);
    commit_table(t, 6000, 1, status);
    score(status == COMMIT_OK, "full table accepted");
    run_build(6000);
    check_fh_stream();
    random_table(t, 128, 150, 0, 20, 0);
    fork
      commit_table(t, 6002, 0, status);
      begin
        wait_cycles(1000);
        run_build(6001);
      end
    join
    $display("  check through a build took %0d cycles", check_cycles);
  endtask

  // A restart or a new build start in mid-build drops the build and the tail
  task automatic hand_slices(int unsigned t);
    slices_valid = 1;
    slices_prev  = slices_of(t - 1);
    slices_this  = slices_of(t);
    slices_next  = slices_of(t + 1);
    @(negedge clk);
    slices_valid = 0;
  endtask

  task automatic abort_builds();
    $display("test: timeline restart and build start in mid-build");
    @(negedge clk);
    build_start = 1;
    build_frame = 5000;
    @(negedge clk);
    build_start = 0;
    hand_slices(5000);
    wait_cycles(rand_range(100, 400));
    restart_timeline();
    run_build(5001);
    score(1, "build after a restart");
    run_build(5002);

    // New start during the sweep of the previous build
    begin
      @(negedge clk);
      build_start = 1;
      build_frame = 5003;
      @(negedge clk);
      build_start = 0;
      hand_slices(5003);
      wait_cycles(600);
      model.have_tail = 0;
      run_build(5004);
    end
  endtask

  // Reset in mid-build, then a clean build from the cleared table
  task automatic reset_mid_build();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    $display("test: reset in mid-build");
    @(negedge clk);
    build_start = 1;
    build_frame = 7000;
    @(negedge clk);
    build_start = 0;
    wait_cycles(50);
    reset_dut();
    random_table(t, 60, 800, 2, 30, 10);
    commit_table(t, 7002, 1, status);
    run_build(7001);
    run_build(7002);
    check_fh_stream();
    run_build(7003);
  endtask

  task automatic restart_timeline();
    @(negedge clk);
    timeline_restart = 1;
    @(negedge clk);
    timeline_restart = 0;
    model.have_tail  = 0;
  endtask

  // Gaps of exactly ovh and ovh + 1 words, a burst that fills its gap exactly and an append that
  // fits exactly. Every profile has pre 23 and ovh 24 here.
  task automatic boundary_cases();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    int starts[7] = '{0, 148, 297, 524, 682, 9977, 10151};
    $display("test: gaps and appends on exact boundaries");
    uniform_setup();
    foreach (t[i]) t[i] = '0;
    for (int i = 0; i < 7; i++) begin
      onu_t o = (i == 5) ? onu_t'(7) : onu_t'(200 + i);
      t[i] = '{
          kind: PERIODIC_FIXED,
          queue: queue_t'(o * QUEUES_PER_ONU),
          period_log2: 3'd0,
          phase: 7'd0,
          onu: o,
          reserved: '0,
          offset: word_t'(starts[i] + 23),
          length: 16'd100
      };
    end
    commit_table(t, 8500, 1, status);
    sweep_override = '{
        '{queue: 10'd20, onu: 8'd5, words: 40},
        '{queue: 10'd21, onu: 8'd5, words: 40},
        '{queue: 10'd24, onu: 8'd6, words: 10},
        '{queue: 10'd25, onu: 8'd6, words: 5},
        '{queue: 10'd28, onu: 8'd7, words: 20},
        '{queue: 10'd29, onu: 8'd7, words: 30}
    };
    use_override = 1;
    run_build(8500);
    use_override = 0;
    score(model.records.size() == 7 + 7, "boundary build has the expected record count");
    score(model.appended_count == 2, "exact fit is appended");
    score(model.records[2].grant.start_word == 295 && model.records[2].grant.length == 1,
          "gap of ovh words is skipped and ovh + 1 words take one word");
    score(model.records[9].grant.start_word == 829 && model.records[9].grant.flags.first,
          "record after an exactly filled gap opens a new burst in the next gap");
    random_setup();
  endtask

  // Empty the table and give every profile pre 23 and ovh 24, with every ONU active on channel 0
  task automatic uniform_setup();
    new_phase();
    window_rate = 0;
    blocked_per_mille = 0;
    set_margin(1);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      profile_active[p] = '0;
      profile_active[p].guard = 8'd10;
      profile_active[p].preamble = 8'd10;
      profile_active[p].delimiter = 4'd2;
      profile_shadow[p] = profile_active[p];
      model.profile[p] = profile_active[p];
    end
    for (int o = 0; o < NUM_ONUS; o++) begin
      onu_active[o] = '{active: 1'b1, channels: 2'b01, profile: profile_t'(o)};
      onu_shadow[o] = onu_active[o];
      model.onu[o]  = onu_active[o];
    end
  endtask

  // Go back to random profiles, ONUs and windows
  task automatic random_setup();
    window_rate = 30;
    blocked_per_mille = 10;
    new_phase();
    random_profiles(0);
    random_onus(90, 85);
  endtask

  // Replace the window plan from frame first on by the windows a test places itself
  function automatic void clear_windows(int unsigned first, int unsigned last);
    forget_windows();
    window_planned = 1;
    plan_first = first;
    plan_last = last;
    window_busy_until = longint'(last + 1) * WORDS_PER_FRAME;
    for (int unsigned p = first; p <= last; p++) window_plan[p] = '0;
  endfunction

  function automatic void put_window(int unsigned p, int start, int length);
    window_plan[p] = '{
        valid: 1'b1,
        discovery: 1'b0,
        onu: 8'd9,
        start: word_t'(start),
        length: window_len_t'(length)
    };
  endfunction

  function automatic periodic_entry_t entry_at(periodic_kind_e kind, int onu, int period_log2,
                                               int offset, int length);
    periodic_entry_t e = '0;
    e.kind = kind;
    e.queue = queue_t'(onu * QUEUES_PER_ONU);
    e.period_log2 = 3'(period_log2);
    e.onu = onu_t'(onu);
    e.offset = word_t'(offset);
    e.length = len_t'(length);
    return e;
  endfunction

  // Suspension by the slices of T - 1, T and T + 1, a window longer than two frames, and the build
  // limit from a tail slice of T + 1. Every profile has pre 23 here.
  task automatic slice_cases();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    int unsigned f = 8701;
    int by_prev = model.suspended_by_prev;
    int by_next = model.suspended_by_next;
    logic [15:0] count_before;
    $display("test: suspension across the frame boundary and windows longer than a frame");
    uniform_setup();

    // Fixed [-13, 111) and fixed [48477, 48701) in odd frames, fronthaul [19977, 20301) in every
    // frame
    foreach (t[i]) t[i] = '0;
    t[0] = entry_at(PERIODIC_FIXED, 1, 1, 10, 100);
    t[1] = entry_at(PERIODIC_FRONTHAUL, 2, 0, 20000, 300);
    t[2] = entry_at(PERIODIC_FIXED, 3, 1, 48500, 200);
    t[0].phase = 7'd1;
    t[2].phase = 7'd1;
    commit_table(t, f, 1, status);
    score(status == COMMIT_OK, "slice test table accepted");

    // Slices at the end of T - 1, over the fronthaul entry in T and early in T + 1
    clear_windows(f - 8, f + 30);
    put_window(f - 1, 48590, 10);
    put_window(f, 19990, 20);
    put_window(f + 1, 50, 100);
    count_before = suspended_count;
    run_build(f);
    check_fh_stream();
    score(
        model.suspends.size() == 3 && model.suspends[0] == 10'd4 && model.suspends[1] == 10'd8 &&
              model.suspends[2] == 10'd12,
        "entries under slices of T - 1, T and T + 1 suspended");
    score(model.suspended_by_prev == by_prev + 1, "a footprint starting below 0 meets T - 1");
    score(model.suspended_by_next == by_next + 1, "a footprint ending past 48,600 meets T + 1");
    score(suspended_count == count_before + 16'd3, "suspended count advanced by three");
    score(model.limit == WORDS_PER_FRAME, "limit at word 0 of T + 1, which opens a slice");

    // Moved just clear of the footprints, the slices suspend nothing
    put_window(f + 3, 48570, 10);
    put_window(f + 4, 19000, 20);
    put_window(f + 5, 200, 100);
    run_build(f + 4);
    score(model.suspends.size() == 0, "slices just clear of the footprints suspend nothing");

    // A 100,000-word window opens in T at word 30000, covers T + 1 and ends at word 32800 of T + 2
    put_window(f + 10, 30000, 100000);
    run_build(f + 10);
    score(
        seen_records.size() > 0 && seen_records[$].grant.flags.ranging &&
              seen_records[$].grant.length == 16'd34464 && seen_records[$].grant.length_high == 3'd1,
        "window record carries the 19-bit length");
    score(model.limit == WORDS_PER_FRAME, "limit from the tail slice of T + 1");
    score(seen_budget.capacity == 24'(19866 + 9699 - 2 * 24),
          "budget of the gaps before the window");
    score(model.suspends.size() == 1 && model.suspends[0] == 10'd12,
          "entry under the opening slice suspended");

    // T + 1 lies wholly under the window, and T + 2 under its last slice up to word 32800
    run_build(f + 11);
    score(model.suspends.size() == 1 && model.suspends[0] == 10'd8,
          "occurrence under a whole-frame slice suspended");
    score(seen_budget.capacity == 0 && seen_records.size() == 0, "quiet frame has no capacity");
    run_build(f + 12);
    score(model.suspends.size() == 2 && model.suspends[0] == 10'd4 && model.suspends[1] == 10'd8,
          "entries under the last tail slice suspended");
    random_setup();
  endtask

  // More sweep records than the map can take: the buffer keeps MAX_GRANTS, the rest are refunded
  task automatic sweep_overflow();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    $display("test: sweep longer than MAX_GRANTS records");
    new_phase();
    window_rate = 0;

    // Block no ONU, because the hand-made sweep does not skip blocked ONUs as the allocator does
    blocked_per_mille = 0;
    for (int o = 0; o < 140; o++) begin
      onu_active[o] = '{active: 1'b1, channels: 2'b01, profile: profile_t'(o)};
      onu_shadow[o] = onu_active[o];
      model.onu[o]  = onu_active[o];
    end
    // Ten fronthaul entries count as records, so the cursor reaches the limit before the buffer
    foreach (t[i]) t[i] = '0;
    for (int i = 0; i < 10; i++) begin
      t[i] = '{
          kind: PERIODIC_FRONTHAUL,
          queue: queue_t'(1000 + i),
          period_log2: 3'd0,
          phase: 7'd0,
          onu: onu_t'(240 + i),
          reserved: '0,
          offset: word_t'(40000 + 600 * i),
          length: 16'd200
      };
    end
    commit_table(t, 8000, 1, status);
    sweep_override.delete();
    for (int k = 0; k < MAX_GRANTS + 8; k++) begin
      sweep_override.push_back('{queue: queue_t'(k), onu: onu_t'(k / QUEUES_PER_ONU), words: 1});
    end
    use_override = 1;
    refunds_any_order = 1;
    run_build(8000);
    check_fh_stream();
    use_override = 0;
    refunds_any_order = 0;
    score(model.refunds.size() == 18, "records past MAX_GRANTS are refunded");
    window_rate = 30;
    blocked_per_mille = 10;
    new_phase();
    random_onus(90, 85);
  endtask

  // One gap and no reserved record: the budget gives every slot and the map holds MAX_GRANTS
  task automatic full_map();
    $display("test: map of exactly MAX_GRANTS grant records");
    new_phase();
    window_rate = 0;
    blocked_per_mille = 0;
    for (int o = 0; o < MAX_GRANTS / QUEUES_PER_ONU; o++) begin
      onu_active[o] = '{active: 1'b1, channels: 2'b01, profile: profile_t'(o)};
      onu_shadow[o] = onu_active[o];
      model.onu[o]  = onu_active[o];
    end
    sweep_override.delete();
    for (int k = 0; k < MAX_GRANTS; k++) begin
      sweep_override.push_back('{queue: queue_t'(k), onu: onu_t'(k / QUEUES_PER_ONU), words: 2});
    end
    use_override = 1;
    run_build(9000);
    use_override = 0;
    score(seen_budget.slots == MAX_GRANTS, $sformatf("one gap gives %0d slots", seen_budget.slots));
    score(seen_records.size() == MAX_GRANTS && model.refunds.size() == 0, $sformatf(
          "map of %0d records with %0d refunds", seen_records.size(), model.refunds.size()));
    window_rate = 30;
    blocked_per_mille = 10;
    new_phase();
    random_onus(90, 85);
  endtask

  // Empty the active table before the configuration changes under it
  task automatic new_phase();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    restart_timeline();
    foreach (t[i]) t[i] = '0;
    commit_table(t, 0, 1, status);
    swap_now();
    check_fh_stream();
  endtask

  // Cycle counts with every ready high, for a full table and for a sparse one with many grants
  task automatic measure_cycles();
    periodic_entry_t t[PERIODIC_ENTRIES];
    commit_status_e status;
    int unsigned f = 9000;
    $display("test: cycle counts with ready always high");
    preload_ready_pct = 100;
    build_ready_pct = 100;
    refund_ready_pct = 100;
    fixed_ready_pct = 100;
    sweep_valid_pct = 100;
    sweep_fill_pct = 100;
    window_rate = 100;
    multi_frame_pct = 0;
    crossing_pct = 0;
    frame_end_pct = 0;
    forced_pct = 0;
    measure = 1;
    new_phase();
    random_profiles(0);
    random_onus(100, 100);
    for (int k = 0; k < 4; k++) begin
      if (k == 0) want_max = 30;
      if (k == 0) random_table(t, 128, 120, 0, 10, 0);
      if (k == 2) random_table(t, 8, 400, 0, 10, 0);
      if (k == 0 || k == 2) begin
        int used = 0;
        foreach (t[i]) used += plc_model::used(t[i]);
        commit_table(t, f + k, 1, status);
        $display("  table of %0d entries, commit %0s after %0d cycles", used, status.name(),
                 check_cycles);
      end
      run_build(f + k);
      if (k == 0 || k == 2) check_fh_stream();
      if (k == 0) begin
        periodic_entry_t other[PERIODIC_ENTRIES];
        random_table(other, 128, 120, 0, 10, 0);
        commit_table(other, f + 2, 0, status);
        $display("  full new table against the full old table, check %0s after %0d cycles",
                 status.name(), check_cycles);
      end
      $display(
          "  %0d reserved records: reserved list to budget %0d cycles, %0d sweep beats in %0d cycles, then %0d cycles to the last of %0d records",
          model.reserved_records, cycles_reserve, last_sweep_beats, cycles_sweep, cycles_place,
          model.records.size());
    end
    measure = 0;
    want_max = 600;
    window_rate = 30;
    multi_frame_pct = 10;
    crossing_pct = 25;
    frame_end_pct = 10;
    preload_ready_pct = 70;
    build_ready_pct = 70;
    refund_ready_pct = 70;
    fixed_ready_pct = 60;
    sweep_valid_pct = 80;
    sweep_fill_pct = 95;
  endtask

  initial begin
    static int seed = 1;
    commit_status_e status;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    model = new(CHANNEL);
    $display("tb_plc: seed %0d", seed);

    config_active = '0;
    config_shadow = '0;
    check_start = 0;
    check_frame = '0;
    commit_accepted = 0;
    commit_frame = '0;
    fixed_ready = 0;
    commit_swap = 0;
    build_start = 0;
    build_frame = '0;
    timeline_restart = 0;
    slices_valid = 0;
    slices_prev = '0;
    slices_this = '0;
    slices_next = '0;
    blocked_onus = '0;
    sweep_valid = 0;
    sweep = '0;
    table_req = '0;
    window_rate = 30;
    set_margin(2);
    set_discovery(0, 20000, 500);
    random_profiles(0);
    random_onus(90, 85);
    wait_cycles(3);

    clear_after_reset();
    reserved_readback();
    host_readback();
    commit_checks();
    reserve_cases();

    $display("test: random builds, moderate tables");
    new_phase();
    set_margin(rand_range(1, 7));
    set_discovery(0, rand_range(0, 3000), rand_range(50, 1500));
    random_builds(60, 100, 40, 2000, 30);

    $display("test: dense tables with short gaps and splits");
    new_phase();
    set_discovery(0, rand_range(0, 2000), rand_range(50, 600));
    random_builds(40, 400, 128, 300, 40);

    $display("test: forced refunds over the budget");
    forced_pct = 100;
    random_builds(25, 600, 30, 1500, 30);
    forced_pct = 0;

    $display("test: wide profiles and many blocked ONUs");
    new_phase();
    random_profiles(1);
    set_margin(7);
    blocked_per_mille = 150;
    random_onus(80, 70);
    random_builds(25, 800, 60, 1200, 40);
    blocked_per_mille = 10;
    new_phase();
    random_profiles(0);
    set_margin(1);
    random_onus(90, 85);

    $display("test: windows ending at the frame end and entries at the frame start");
    window_rate = 60;
    multi_frame_pct = 0;
    crossing_pct = 10;
    frame_end_pct = 70;
    exact_end_pct = 80;
    table_head_pct = 35;
    early_pct = 100;
    set_discovery(0, rand_range(44000, 48500), rand_range(50, 1500));
    random_builds(60, 1200, 60, 1500, 30);

    $display("test: windows at the frame start and entries crossing into it");
    window_rate   = 70;
    frame_end_pct = 0;
    set_discovery(0, rand_range(0, 40), rand_range(50, 3000));
    random_builds(60, 1400, 60, 2500, 30);
    window_rate = 30;
    multi_frame_pct = 10;
    crossing_pct = 25;
    frame_end_pct = 10;
    exact_end_pct = 50;
    table_head_pct = 15;
    early_pct = 50;
    new_phase();

    commit_head_cases();
    carried_tail_check();
    read_during_check();
    check_during_build();
    abort_builds();
    reset_mid_build();
    boundary_cases();
    slice_cases();
    sweep_overflow();
    full_map();
    measure_cycles();

    $display("coverage: %0d builds, %0d with refunds, %0d split pieces, %0d appended records",
             build_count, refund_builds, split_records, appended_records);
    $display("coverage: %0d builds carried a tail in, %0d ran past the frame end", tail_builds,
             boundary_builds);
    $display(
        "coverage: %0d builds with a tail slice, %0d with a tail slice in T + 1, %0d opened a window longer than a frame",
        tail_slice_builds, next_tail_builds, long_window_builds);
    $display("coverage: %0d suspensions, %0d decided by T - 1 and %0d by T + 1", suspend_count,
             model.suspended_by_prev, model.suspended_by_next);
    $display(
        "coverage: %0d builds took the head of E from the new tables, %0d random commits refused by CARRIED_TAIL",
        new_head_builds, tail_refusals);
    score(refund_builds > 0, "some builds refunded words");
    score(split_records > 0, "some allocations were split across gaps");
    score(appended_records > 0, "some dynamic records were appended to fixed grants");
    score(tail_builds > 0, "some builds started with a carried tail");
    score(tail_slice_builds > 0 && next_tail_builds > 0 && long_window_builds > 0,
          "some builds had tail slices and windows longer than a frame");
    score(model.suspended_by_prev > 1 && model.suspended_by_next > 1,
          "random builds suspended entries across the boundary both ways");
    score(new_head_builds > 20, "random builds took the head of E from the new tables");
    score(reserve_checks > 20, $sformatf(
          "frame reserve compared on %0d passing checks", reserve_checks));
    $display("tb_plc: done at cycle %0d", cycle);
    $finish;
  end

  // Stop a hung run at about twice the length of a passing one (about 600,000 cycles)
  localparam int unsigned WATCHDOG_CYCLES = 1_200_000;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      failed++;
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Print the result after the simulator's finish notice
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
