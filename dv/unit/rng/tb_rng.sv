// Equalization unit testbench

module tb_rng;
  import elw_pkg::*;

  localparam int FRAMES = 90;
  localparam int FRAME_CYCLES = 1000;
  localparam int LEAD = 3;
  localparam int FIRST_TICK = 600;
  localparam frame_t FIRST_RX_FRAME = 32'h0000_FFC0;
  localparam int DRIFTING = 24;

  typedef struct {
    onu_t onu;
    eqd_t eqd;
    rframe_t frame;
  } update_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  config_t config_value;
  onu_entry_t onu_active[NUM_ONUS];
  profile_entry_t profile_active[NUM_PROFILES];
  frame_t rx_frame;
  logic frame_tick;
  logic timeline_restart;
  logic build_start;
  frame_t build_frame;
  logic ranging_request;
  onu_t ranging_onu;
  logic windows_valid;
  window_t window_this;
  window_t window_next;
  logic [NUM_ONUS-1:0] blocked_onus;
  logic window_plan_valid;
  window_plan_t window_plan;
  logic eqd_valid;
  logic eqd_ready;
  map_eqd_t eqd_record;
  logic eqd_last;
  logic commit_valid;
  map_commit_t commit;
  logic rx_valid;
  rx_event_t rx_event;
  table_req_t table_req;
  table_rsp_t table_rsp;
  event_t event_data;

  elw_rng #(
      .CHANNEL(0)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .config_i           (config_value),
      .onu_active_i       (onu_active),
      .profile_active_i   (profile_active),
      .rx_frame_i         (rx_frame),
      .frame_tick_i       (frame_tick),
      .timeline_restart_i (timeline_restart),
      .build_start_i      (build_start),
      .build_frame_i      (build_frame),
      .ranging_request_i  (ranging_request),
      .ranging_onu_i      (ranging_onu),
      .windows_valid_o    (windows_valid),
      .window_this_o      (window_this),
      .window_next_o      (window_next),
      .blocked_onus_o     (blocked_onus),
      .window_plan_valid_o(window_plan_valid),
      .window_plan_o      (window_plan),
      .eqd_valid_o        (eqd_valid),
      .eqd_ready_i        (eqd_ready),
      .eqd_o              (eqd_record),
      .eqd_last_o         (eqd_last),
      .map_commit_valid_i (commit_valid),
      .map_commit_i       (commit),
      .rx_event_valid_i   (rx_valid),
      .rx_event_i         (rx_event),
      .table_req_i        (table_req),
      .table_rsp_o        (table_rsp),
      .event_o            (event_data)
  );

  // ---------------------------------------------------------------------------
  // Checks and clock
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of Equalization and Quiet windows
  // ---------------------------------------------------------------------------

  int count[NUM_ONUS];
  int previous[NUM_ONUS];
  bit queued[NUM_ONUS];
  bit effective_valid[NUM_ONUS];
  rframe_t effective[NUM_ONUS];
  eqd_t eqd_table[NUM_ONUS];
  update_t filter_queue[$];
  int filter_stamp[$];
  update_t host_queue[$];
  int host_stamp[$];
  int stamp = 0;
  update_t retry[$];
  update_t inflight[$];
  frame_t inflight_frame;
  window_t plans[frame_t];
  bit armed = 0;
  frame_t next_discovery = '0;
  onu_t ranging_queue[$];

  update_t want_records[$];
  logic [NUM_ONUS-1:0] want_blocked;
  window_t want_this;
  window_t want_next;
  window_plan_t want_plan[$];
  event_t want_events[$];
  event_t events[$];
  int completions = 0;
  int blocked_total = 0;
  int retried = 0;
  int discovery_windows = 0;
  int ranging_windows = 0;

  function automatic int serial(rframe_t a, rframe_t b);
    return int'($signed(16'(a - b)));
  endfunction

  function automatic int guard_of(onu_t onu);
    return int'(profile_active[onu_active[onu].profile].guard);
  endfunction

  // A matched residual, filtered unless an update of the ONU waits or is not yet effective
  function automatic void model_residual(onu_t onu, rframe_t frame, int residual);
    int next;
    if (queued[onu]) return;
    if (effective_valid[onu] && serial(frame, effective[onu]) < 0) return;
    if (residual == 0) next = 0;
    else if (residual == previous[onu]) next = (count[onu] == 15) ? 15 : count[onu] + 1;
    else next = 1;
    previous[onu] = residual;
    count[onu] = next;
    if (next != 0 && next >= int'(config_value.filter_count)) begin
      int value;
      value = int'(eqd_table[onu]) - residual;
      if (value < 0) value = 0;
      filter_queue.push_back('{onu: onu, eqd: eqd_t'(value), frame: frame});
      filter_stamp.push_back(stamp++);
      count[onu]  = 0;
      queued[onu] = 1;
      completions++;
    end
  endfunction

  function automatic void model_host_write(onu_t onu, eqd_t value);
    host_queue.push_back('{onu: onu, eqd: value, frame: '0});
    host_stamp.push_back(stamp++);
    queued[onu] = 1;
  endfunction

  function automatic void model_restart();
    filter_queue.delete();
    filter_stamp.delete();
    host_queue.delete();
    host_stamp.delete();
    retry.delete();
    inflight.delete();
    foreach (count[o]) begin
      count[o] = 0;
      previous[o] = 0;
      queued[o] = 0;
      effective_valid[o] = 0;
    end
    plans.delete();
    armed = 1;
  endfunction

  // Take retried updates, then the oldest eligible ones, and plan T + 16
  function automatic void model_build(frame_t frame, rframe_t tick);
    frame_t  planned;
    window_t plan;
    want_records.delete();
    want_blocked = '0;
    foreach (retry[k]) want_records.push_back(retry[k]);
    retried += retry.size();
    retry.delete();
    while (want_records.size() < MAX_EQD_PER_FRAME) begin
      bit filter_ok;
      filter_ok = filter_queue.size() > 0 && serial(tick, filter_queue[0].frame) >= 2;
      if (filter_ok && (host_queue.size() == 0 || filter_stamp[0] < host_stamp[0])) begin
        want_records.push_back(filter_queue.pop_front());
        void'(filter_stamp.pop_front());
      end else if (host_queue.size() > 0) begin
        want_records.push_back(host_queue.pop_front());
        void'(host_stamp.pop_front());
      end else begin
        break;
      end
    end
    foreach (want_records[k]) begin
      onu_t onu;
      int   move;
      onu = want_records[k].onu;
      queued[onu] = 0;
      effective_valid[onu] = 1;
      effective[onu] = rframe_t'(frame);
      move = int'(want_records[k].eqd) - int'(eqd_table[onu]);
      if (move > guard_of(onu) || -move > guard_of(onu)) begin
        want_blocked[onu] = 1'b1;
        blocked_total++;
      end
    end
    inflight = want_records;
    inflight_frame = frame;

    want_this = plans.exists(frame) ? plans[frame] : '0;
    want_next = plans.exists(frame + 1) ? plans[frame+1] : '0;
    planned = frame + frame_t'(BOOKING_HORIZON);
    plan = '0;
    if (config_value.discovery_length != 0) begin
      if (config_value.discovery_enable && (armed || $signed(planned - next_discovery) >= 0)) begin
        plan = '{
            valid: 1'b1,
            discovery: 1'b1,
            onu: '0,
            start: config_value.discovery_offset,
            length: config_value.discovery_length
        };
        armed = 0;
        next_discovery = planned + frame_t'(config_value.discovery_period);
        discovery_windows++;
      end else if (ranging_queue.size() > 0) begin
        plan = '{
            valid: 1'b1,
            discovery: 1'b0,
            onu: ranging_queue.pop_front(),
            start: config_value.discovery_offset,
            length: config_value.discovery_length
        };
        ranging_windows++;
      end
    end
    plans[planned] = plan;
    if (plan.valid) begin
      want_plan.push_back('{frame: planned, start: plan.start, length: plan.length});
    end
  endfunction

  function automatic void model_commit(map_outcome_e outcome, frame_t frame);
    if (inflight.size() == 0 || frame != inflight_frame) return;
    if (outcome == COMMIT_LOST) begin
      retry = inflight;
    end else begin
      foreach (inflight[k]) begin
        eqd_table[inflight[k].onu] = inflight[k].eqd;
        want_events.push_back('{valid: 1'b1, event_type: EVT_EQD_UPDATE,
                              id: EVENT_ID_W'(inflight[k].onu), frame: rframe_t'(frame)});
      end
    end
    inflight.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  map_eqd_t records_seen[$];
  int builds_checked = 0;
  int plans_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (event_data.valid) events.push_back(event_data);
      if (window_plan_valid) begin
        check(want_plan.size() > 0 && window_plan == want_plan[0], $sformatf(
              "window plan %p, expected %p", window_plan, want_plan.size() ? want_plan[0] : '0));
        if (want_plan.size() > 0) void'(want_plan.pop_front());
        plans_seen++;
      end
      if (windows_valid) begin
        check(blocked_onus == want_blocked, "blocked ONUs");
        check(window_this == want_this, $sformatf(
              "window of T %p, expected %p", window_this, want_this));
        check(window_next == want_next, $sformatf(
              "window of T + 1 %p, expected %p", window_next, want_next));
      end
      if (eqd_valid && eqd_ready) begin
        if (eqd_last) begin
          check(eqd_record.rec_type == map_type_e'(0), "terminator carries no record");
          check(records_seen.size() == want_records.size(), $sformatf(
                "build of %0h: %0d EqD records, expected %0d",
                build_frame,
                records_seen.size(),
                want_records.size()
                ));
          foreach (records_seen[k]) begin
            if (k < want_records.size()) begin
              check(
                  records_seen[k].rec_type == MAP_EQD &&
                    records_seen[k].onu == want_records[k].onu &&
                    records_seen[k].eqd == want_records[k].eqd &&
                    records_seen[k].effective_frame == build_frame,
                  $sformatf(
                  "EqD record %0d %p, expected onu %0d eqd %0d",
                  k,
                  records_seen[k],
                  want_records[k].onu,
                  want_records[k].eqd
                  ));
            end
          end
          records_seen.delete();
          builds_checked++;
        end else begin
          records_seen.push_back(eqd_record);
        end
      end
    end
  end

  always @(negedge clk) eqd_ready <= ($urandom_range(99) < 60);

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int drift[NUM_ONUS];

  task automatic send_rx(rx_kind_e kind, onu_t onu, rframe_t frame, int residual);
    rx_valid = 1'b1;
    rx_event = '0;
    rx_event.kind = kind;
    rx_event.onu = onu;
    rx_event.frame = frame;
    rx_event.residual = RESIDUAL_W'(residual);
    if (kind == RX_MATCH) model_residual(onu, frame, residual);
    if (kind == RX_RANGING) begin
      want_events.push_back('{valid: 1'b1, event_type: EVT_RANGING_RESULT, id: EVENT_ID_W'(onu),
                            frame: frame});
    end
    @(negedge clk);
    rx_valid = 1'b0;
  endtask

  task automatic host_access(bit write, int index, eqd_t value);
    eqd_t expected;
    table_req = '0;
    table_req.valid = 1'b1;
    table_req.write = write;
    table_req.table_id = TBL_EQD;
    table_req.index = 10'(index);
    table_req.wdata = 32'(value);
    expected = eqd_table[onu_t'(index)];
    if (write) model_host_write(onu_t'(index), value);
    do @(negedge clk); while (!table_rsp.ack);
    if (!write) begin
      check(table_rsp.rdata == 32'(expected), $sformatf(
            "EqD read of ONU %0d: %0d, expected %0d", index, table_rsp.rdata, expected));
    end
    table_req = '0;
    @(negedge clk);
  endtask

  // Requests for other tables or channels get no answer
  task automatic foreign_access();
    bit acked = 0;
    table_req = '0;
    table_req.valid = 1'b1;
    table_req.table_id = ($urandom_range(1) == 0) ? TBL_ONU : TBL_EQD;
    table_req.channel = (table_req.table_id == TBL_EQD);
    table_req.index = 10'($urandom_range(255));
    repeat (6) begin
      @(negedge clk);
      acked |= table_rsp.ack;
    end
    check(!acked, "request for another table or channel answered");
    table_req = '0;
    @(negedge clk);
  endtask

  task automatic commit_at(longint when, map_outcome_e outcome, frame_t frame);
    wait_cycle(when);
    commit_valid = 1'b1;
    commit = '{outcome: outcome, frame: frame};
    model_commit(outcome, frame);
    @(negedge clk);
    commit_valid = 1'b0;
  endtask

  initial begin
    int seed;
    frame_t next_build;
    bit building;
    map_outcome_e lost_pending;
    frame_t lost_frame;
    bit lost_due;
    int accesses;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    frame_tick = 1'b0;
    timeline_restart = 1'b0;
    build_start = 1'b0;
    build_frame = '0;
    ranging_request = 1'b0;
    ranging_onu = '0;
    commit_valid = 1'b0;
    commit = '0;
    rx_valid = 1'b0;
    rx_event = '0;
    table_req = '0;
    rx_frame = FIRST_RX_FRAME - 1;
    config_value = '0;
    config_value.filter_count = 4'd3;
    config_value.discovery_period = 8'd5;
    config_value.discovery_offset = 16'd20000;
    config_value.discovery_length = 16'd600;
    profile_active[0] = '0;
    profile_active[0].guard = 8'd3;
    profile_active[1] = '0;
    profile_active[1].guard = 8'd6;
    profile_active[2] = '0;
    profile_active[2].guard = 8'd20;
    profile_active[3] = '0;
    profile_active[3].guard = 8'd200;
    foreach (onu_active[o]) onu_active[o] = onu_entry_t'($urandom);
    foreach (eqd_table[o]) eqd_table[o] = '0;
    foreach (drift[o]) drift[o] = 0;
    lost_due   = 0;
    building   = 0;
    next_build = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_rng: %0d frames, seed %0d", FRAMES, seed);

    for (int k = 0; k < FRAMES; k++) begin
      longint tick;
      tick = FIRST_TICK + longint'(k) * FRAME_CYCLES;

      // Change the configuration at the tick, as the register block does
      wait_cycle(tick - 1);
      if (k == 0 || (k > 4 && $urandom_range(29) == 0)) begin
        config_value.enable = 1'b1;
      end else if (k > 4 && $urandom_range(39) == 0) begin
        config_value.enable = 1'b0;
      end
      if (k == 2 || $urandom_range(19) == 0) begin
        bit was;
        was = config_value.discovery_enable;
        config_value.discovery_enable = (k == 2) ? 1'b1 : !was;
        if (config_value.discovery_enable && !was) armed = 1;
      end
      if ($urandom_range(15) == 0) config_value.discovery_period = 8'($urandom_range(7));
      if ($urandom_range(15) == 0)
        config_value.discovery_length = ($urandom_range(
            5
        ) == 0) ? 16'd0 : 16'(1 + $urandom_range(
            2000
        ));
      if ($urandom_range(15) == 0) config_value.filter_count = 4'(1 + $urandom_range(4));
      @(negedge clk);

      // Tick, then the build two cycles later
      rx_frame   = FIRST_RX_FRAME + frame_t'(k);
      frame_tick = 1'b1;
      if (config_value.enable && !building) begin
        plans.delete();
        armed = 1;
        building = 1;
        next_build = rx_frame + LEAD;
      end else if (!config_value.enable) begin
        building = 0;
      end
      @(negedge clk);
      frame_tick = 1'b0;
      if (lost_due) begin
        commit_valid = 1'b1;
        commit = '{outcome: COMMIT_LOST, frame: lost_frame};
        model_commit(COMMIT_LOST, lost_frame);
        lost_due = 0;
      end
      @(negedge clk);
      commit_valid = 1'b0;
      if (building) begin
        build_start = 1'b1;
        build_frame = next_build;
        model_build(next_build, rframe_t'(rx_frame));
        next_build++;
      end
      @(negedge clk);
      build_start = 1'b0;

      // Receiver results for bursts of this frame and a few late ones of the last
      wait_cycle(tick + 200);
      for (int o = 0; o < DRIFTING; o++) begin
        if ($urandom_range(9) == 0)
          drift[o] = ($urandom_range(
              2
          ) == 0) ? 0 : $urandom_range(
              1
          ) ? int'($urandom_range(
              1, 4
          )) : -int'($urandom_range(
              1, 4
          ));
      end
      if (k % 9 == 4) begin
        for (int o = DRIFTING; o < DRIFTING + 12; o++) drift[o] = 1 + $urandom_range(2);
      end
      for (int b = 0; b < 3; b++) begin
        for (int o = 0; o < DRIFTING + 12; o++) begin
          if (o < DRIFTING || k % 9 == 4 || k % 9 == 5) begin
            int residual;
            rframe_t frame;
            residual = ($urandom_range(19) == 0) ? int'($urandom_range(7)) : drift[o];
            frame = rframe_t'(rx_frame) - (($urandom_range(7) == 0) ? 16'd1 : 16'd0);
            if ($urandom_range(3) != 0) send_rx(RX_MATCH, onu_t'(o), frame, residual);
            repeat ($urandom_range(2)) @(negedge clk);
          end
        end
      end
      if ($urandom_range(3) == 0) begin
        send_rx(RX_RANGING, onu_t'($urandom), rframe_t'(rx_frame), 0);
      end
      if ($urandom_range(3) == 0) begin
        send_rx(RX_MISSING, onu_t'($urandom_range(DRIFTING - 1)), rframe_t'(rx_frame), 3);
      end

      // Host accesses and ranging requests
      wait_cycle(tick + 700);
      accesses = $urandom_range(3);
      for (int h = 0; h < accesses; h++) begin
        int onu;
        onu = $urandom_range(63);
        if ($urandom_range(1)) begin
          host_access(1'b0, onu, '0);
        end else begin
          int value;
          value = int'(eqd_table[onu]) +
              (($urandom_range(2) == 0) ? int'($urandom_range(300)) : int'($urandom_range(4)));
          host_access(1'b1, onu, eqd_t'(value));
        end
      end
      if (k % 7 == 3) foreign_access();
      if ($urandom_range(2) == 0) begin
        ranging_request = 1'b1;
        ranging_onu = onu_t'($urandom);
        if (ranging_queue.size() < 16) ranging_queue.push_back(ranging_onu);
        @(negedge clk);
        ranging_request = 1'b0;
      end

      // Map outcome of this build
      if (building) begin
        int pick;
        pick = $urandom_range(9);
        if (pick < 6) begin
          commit_at(tick + 850, COMMIT_NORMAL, next_build - 1);
        end else if (pick < 8) begin
          commit_at(tick + 850, COMMIT_FALLBACK, next_build - 1);
        end else begin
          lost_due   = 1;
          lost_frame = next_build - 1;
        end
      end

      // An occasional timeline restart between frames
      if (k > 6 && $urandom_range(24) == 0) begin
        wait_cycle(tick + 900);
        timeline_restart = 1'b1;
        model_restart();
        lost_due = 0;
        building = 0;
        @(negedge clk);
        timeline_restart = 1'b0;
        $display("cycle %0d: timeline restart", cycle);
      end
      if (k % 15 == 14)
        $display("cycle %0d: %0d frames, %0d builds checked", cycle, k + 1, builds_checked);
    end

    repeat (FRAME_CYCLES) @(negedge clk);

    // Final host reads of every ONU that ever drifted
    for (int o = 0; o < DRIFTING + 12; o++) host_access(1'b0, o, '0);

    check(want_plan.size() == 0, $sformatf("%0d window plans never seen", want_plan.size()));
    check(events.size() == want_events.size(), $sformatf(
          "%0d events, expected %0d", events.size(), want_events.size()));
    foreach (want_events[k]) begin
      if (k < events.size() && events[k] != want_events[k]) begin
        check(0, $sformatf("event %0d: %p, expected %p", k, events[k], want_events[k]));
        break;
      end
    end
    check(
        completions > 20 && blocked_total > 0 && retried > 0 && discovery_windows > 0 &&
          ranging_windows > 0,
        "every feature was exercised");
    $display("builds %0d, filter completions %0d, blocked %0d, retried %0d", builds_checked,
             completions, blocked_total, retried);
    $display("windows: %0d discovery, %0d ranging, %0d plans seen", discovery_windows,
             ranging_windows, plans_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * (FIRST_TICK + (FRAMES + 4) * FRAME_CYCLES));
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
