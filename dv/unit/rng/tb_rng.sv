// Equalization unit testbench

module tb_rng;
  import elw_pkg::*;

  localparam int FRAMES = 150;
  localparam int FRAME_CYCLES = 4000;
  localparam int LEAD = 3;
  localparam int FIRST_TICK = 600;
  localparam frame_t FIRST_RX_FRAME = 32'h0000_FFC0;
  localparam int DRIFTING = 24;

  // Fronthaul entries name ONUs that get no EqD update, so that no update holds its ONU
  localparam int FRONTHAUL_ONU_FIRST = 128;
  localparam int DRAIN_FRAMES = 100;
  localparam int HOLD_FRAMES = 30;
  localparam int HOLD_ONU = 200;
  localparam int DIRECTED_FRAMES = 30;
  localparam int LATE_STREAM = 700;
  localparam int ASSURED_ONU = 220;
  localparam int QUEUE_FRAMES = 40;
  localparam int REFUSED_WRITES = 16;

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
  config_t config_shadow_value;
  logic commit_accepted;
  frame_t commit_frame;
  logic commit_swap;
  logic fh_commit_valid;
  onu_entry_t onu_active[NUM_ONUS];
  profile_entry_t profile_active[NUM_PROFILES];
  frame_t rx_frame;
  logic frame_tick;
  logic timeline_restart;
  logic build_start;
  frame_t build_frame;
  logic ranging_request;
  onu_t ranging_onu;
  logic fh_valid;
  fh_entry_t fh_entry;
  logic commit_valid;
  map_commit_t commit;
  logic rx_valid;
  rx_event_t rx_event;
  table_req_t table_req;
  logic eqd_ready;

  // Outputs of the units on channels 0 and 1
  logic ranging_full_all[2];
  logic slices_valid_all[2];
  frame_slices_t slices_prev_all[2];
  frame_slices_t slices_this_all[2];
  frame_slices_t slices_next_all[2];
  logic quiet_this_all[2];
  logic [NUM_ONUS-1:0] blocked_onus_all[2];
  logic window_plan_valid_all[2];
  window_plan_t window_plan_all[2];
  logic eqd_valid_all[2];
  map_eqd_t eqd_record_all[2];
  logic eqd_last_all[2];
  table_rsp_t table_rsp_all[2];
  logic [15:0] deferred_count_all[2];
  logic [15:0] forced_count_all[2];
  event_t event_all[2];
  logic [NUM_ONUS-1:0] eqd_hold_all[2];
  logic fh_idle = 1'b1;
  logic [1:0] interval_log2 = '0;
  logic [NUM_ONUS-1:0][3:0] assured_phases = '0;
  logic [8:0] quiet_ahead = '0;
  logic [NUM_ONUS-1:0] held_onus_all[2];

  // The unit on channel 1 sees the same inputs and must give the same window
  // and ranging events with its own channel in them
  for (genvar c = 0; c < 2; c++) begin : g_unit
    elw_rng #(
        .CHANNEL(c)
    ) u_dut (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .config_i           (config_value),
        .config_shadow_i    (config_shadow_value),
        .onu_active_i       (onu_active),
        .profile_active_i   (profile_active),
        .rx_frame_i         (rx_frame),
        .frame_tick_i       (frame_tick),
        .timeline_restart_i (timeline_restart),
        .build_start_i      (build_start),
        .build_frame_i      (build_frame),
        .ranging_request_i  (ranging_request),
        .ranging_onu_i      (ranging_onu),
        .ranging_full_o     (ranging_full_all[c]),
        .commit_accepted_i  (commit_accepted),
        .commit_frame_i     (commit_frame),
        .commit_swap_i      (commit_swap),
        .fh_entry_valid_i   (fh_valid),
        .fh_commit_valid_i  (fh_commit_valid),
        .fh_entry_i         (fh_entry),
        .slices_valid_o     (slices_valid_all[c]),
        .slices_prev_o      (slices_prev_all[c]),
        .slices_this_o      (slices_this_all[c]),
        .slices_next_o      (slices_next_all[c]),
        .quiet_this_o       (quiet_this_all[c]),
        .blocked_onus_o     (blocked_onus_all[c]),
        .eqd_hold_o         (eqd_hold_all[c]),
        .fh_idle_i          (fh_idle),
        .interval_log2_i    (interval_log2),
        .assured_phases_i   (assured_phases),
        .quiet_ahead_i      (quiet_ahead),
        .held_onus_o        (held_onus_all[c]),
        .window_plan_valid_o(window_plan_valid_all[c]),
        .window_plan_o      (window_plan_all[c]),
        .eqd_valid_o        (eqd_valid_all[c]),
        .eqd_ready_i        ((c == 0) ? eqd_ready : 1'b1),
        .eqd_o              (eqd_record_all[c]),
        .eqd_last_o         (eqd_last_all[c]),
        .map_commit_valid_i (commit_valid),
        .map_commit_i       (commit),
        .rx_event_valid_i   (rx_valid),
        .rx_event_i         (rx_event),
        .table_req_i        (table_req),
        .table_rsp_o        (table_rsp_all[c]),
        .deferred_count_o   (deferred_count_all[c]),
        .forced_count_o     (forced_count_all[c]),
        .event_o            (event_all[c])
    );
  end

  // Check channel 0 against the model
  logic ranging_full;
  logic slices_valid;
  frame_slices_t slices_prev;
  frame_slices_t slices_this;
  frame_slices_t slices_next;
  logic quiet_this;
  logic [NUM_ONUS-1:0] blocked_onus;
  logic window_plan_valid;
  window_plan_t window_plan;
  logic eqd_valid;
  map_eqd_t eqd_record;
  logic eqd_last;
  table_rsp_t table_rsp;
  logic [15:0] deferred_count;
  logic [15:0] forced_count;
  event_t event_data;

  assign ranging_full = ranging_full_all[0];
  assign slices_valid = slices_valid_all[0];
  assign slices_prev = slices_prev_all[0];
  assign slices_this = slices_this_all[0];
  assign slices_next = slices_next_all[0];
  assign quiet_this = quiet_this_all[0];
  assign blocked_onus = blocked_onus_all[0];
  assign window_plan_valid = window_plan_valid_all[0];
  assign window_plan = window_plan_all[0];
  assign eqd_valid = eqd_valid_all[0];
  assign eqd_record = eqd_record_all[0];
  assign eqd_last = eqd_last_all[0];
  assign table_rsp = table_rsp_all[0];
  assign deferred_count = deferred_count_all[0];
  assign forced_count = forced_count_all[0];
  assign event_data = event_all[0];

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

  update_t want_records[$];
  logic [NUM_ONUS-1:0] want_blocked;
  event_t want_events[$];
  event_t events[$];
  int completions = 0;
  int blocked_total = 0;
  int retried = 0;
  int host_refusals = 0;

  // Holds of fronthaul ONUs
  bit fh_onus[NUM_ONUS];
  bit hold[NUM_ONUS];
  bit hold_clear[NUM_ONUS];
  logic [NUM_ONUS-1:0] want_hold = '0;
  bit want_hold_flags[$];
  bit inflight_holds[$];
  bit retry_holds[$];
  bit wait_valid = 0;
  update_t wait_update;
  rframe_t wait_release;
  typedef struct {
    int at_once;
    int waited;
    int released;
    int stopped;
  } hold_counts_t;
  hold_counts_t holds = '{default: 0};

  // Assured holds
  update_t assured_list[$];
  rframe_t assured_due[$];
  bit assured_fronthaul[$];
  logic [NUM_ONUS-1:0] want_held = '0;
  typedef struct {
    int taken;
    int released;
    int quiet;
    int limit;
    int dropped;
  } assured_counts_t;
  assured_counts_t assured = '{default: 0};

  `include "rng_window_model.svh"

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
    retry_holds.delete();
    inflight_holds.delete();
    wait_valid = 0;
    assured.dropped += assured_list.size();
    assured_list.delete();
    assured_due.delete();
    assured_fronthaul.delete();
    foreach (hold[o]) begin
      hold[o] = 0;
      hold_clear[o] = 0;
    end
    foreach (count[o]) begin
      count[o] = 0;
      previous[o] = 0;
      queued[o] = 0;
      effective_valid[o] = 0;
    end
    model_restart_windows();
  endfunction

  // Return the large move of an update against the table
  function automatic bit large_move(update_t update);
    int move;
    move = int'(update.eqd) - int'(eqd_table[update.onu]);
    return move > guard_of(update.onu) || -move > guard_of(update.onu);
  endfunction

  // Draw the stimulus of the assured holds from a stream of its own, so that the other random
  // stimulus of a seed stays as it was before the holds existed
  int assured_stream;

  function automatic int unsigned assured_draw(int unsigned high);
    return $unsigned($random(assured_stream)) % (high + 1);
  endfunction

  // Return whether the ONU has an assured queue in phase in the frame at the interval in force
  function automatic bit assured_in_phase(onu_t onu, frame_t frame);
    int k;
    bit hit;
    if (interval_log2 == 2'd3) return 0;
    k   = 1 << interval_log2;
    hit = 0;
    for (int p = 0; p < 4; p++) begin
      if (assured_phases[onu][p] && (p % k) == int'(frame % k)) hit = 1;
    end
    return hit;
  endfunction

  // Return whether an assured hold of the ONU is kept
  function automatic bit assured_kept(onu_t onu);
    foreach (assured_list[i]) begin
      if (assured_list[i].onu == onu) return 1;
    end
    return 0;
  endfunction

  // Take retried updates, then a held update that is due, then the due assured holds, then the
  // oldest eligible ones, and plan T + 16. A large move of a fronthaul ONU holds it, and waits
  // while fh_idle is low. A large move that would block a service frame of an assured queue is
  // kept for k frames.
  function automatic void model_build(frame_t frame, rframe_t tick);
    logic [NUM_ONUS-1:0] blocked_now;
    foreach (hold_clear[o]) begin
      bit kept;
      kept = 0;
      foreach (assured_list[i]) begin
        if (assured_list[i].onu == onu_t'(o) && assured_fronthaul[i]) kept = 1;
      end
      if (hold_clear[o] && !(wait_valid && wait_update.onu == onu_t'(o)) && !kept) hold[o] = 0;
      hold_clear[o] = 0;
    end
    want_records.delete();
    want_hold_flags.delete();
    want_blocked = '0;
    want_held = '0;
    foreach (retry[k]) want_records.push_back(retry[k]);
    foreach (retry_holds[k]) want_hold_flags.push_back(retry_holds[k]);
    retried += retry.size();
    retry.delete();
    retry_holds.delete();
    if (wait_valid && serial(
            rframe_t'(frame), wait_release
        ) >= 0 && want_records.size() < MAX_EQD_PER_FRAME) begin
      want_records.push_back(wait_update);
      want_hold_flags.push_back(1);
      wait_valid = 0;
      holds.released++;
    end
    while (assured_list.size() > 0 && want_records.size() < MAX_EQD_PER_FRAME && serial(
        rframe_t'(frame), assured_due[0]
    ) >= 0) begin
      want_records.push_back(assured_list.pop_front());
      want_hold_flags.push_back(assured_fronthaul.pop_front());
      void'(assured_due.pop_front());
      assured.released++;
    end
    blocked_now = '0;
    foreach (want_records[k]) begin
      if (large_move(want_records[k])) blocked_now[want_records[k].onu] = 1'b1;
    end
    while (want_records.size() < MAX_EQD_PER_FRAME) begin
      bit filter_ok;
      bit from_filter;
      bit needs_hold;
      update_t pick;
      filter_ok = filter_queue.size() > 0 && serial(tick, filter_queue[0].frame) >= 2;
      if (filter_ok && (host_queue.size() == 0 || filter_stamp[0] < host_stamp[0])) begin
        pick = filter_queue[0];
        from_filter = 1;
      end else if (host_queue.size() > 0) begin
        pick = host_queue[0];
        from_filter = 0;
      end else begin
        break;
      end
      needs_hold = large_move(pick) && fh_onus[pick.onu];
      if ((wait_valid && wait_update.onu == pick.onu) ||
          (needs_hold && (hold[pick.onu] || (!fh_idle && wait_valid))) ||
          assured_kept(
              pick.onu
          )) begin
        holds.stopped++;
        break;
      end
      if (from_filter) begin
        void'(filter_queue.pop_front());
        void'(filter_stamp.pop_front());
      end else begin
        void'(host_queue.pop_front());
        void'(host_stamp.pop_front());
      end
      if (needs_hold) hold[pick.onu] = 1;
      if (needs_hold && !fh_idle) begin
        wait_valid   = 1;
        wait_update  = pick;
        wait_release = tick + rframe_t'(BOOKING_HORIZON + 1);
        holds.waited++;
        continue;
      end
      if (large_move(pick) && assured_in_phase(pick.onu, frame) && !blocked_now[pick.onu]) begin
        int k;
        k = 1 << interval_log2;
        if (quiet_ahead[0] || quiet_ahead[2*k]) begin
          assured.quiet++;
        end else if (assured_list.size() == MAX_EQD_PER_FRAME) begin
          assured.limit++;
        end else begin
          assured_list.push_back(pick);
          assured_due.push_back(rframe_t'(frame) + rframe_t'(k));
          assured_fronthaul.push_back(needs_hold);
          want_held[pick.onu] = 1'b1;
          assured.taken++;
          continue;
        end
      end
      if (needs_hold) holds.at_once++;
      if (large_move(pick)) blocked_now[pick.onu] = 1'b1;
      want_records.push_back(pick);
      want_hold_flags.push_back(needs_hold);
    end
    foreach (want_records[k]) begin
      onu_t onu;
      onu = want_records[k].onu;
      queued[onu] = 0;
      effective_valid[onu] = 1;
      effective[onu] = rframe_t'(frame);
      if (large_move(want_records[k])) begin
        want_blocked[onu] = 1'b1;
        blocked_total++;
        if (fh_onus[onu]) begin
          hold[onu] = 1;
          want_hold_flags[k] = 1;
        end
      end
    end
    foreach (hold[o]) want_hold[o] = hold[o];
    inflight = want_records;
    inflight_holds = want_hold_flags;
    inflight_frame = frame;

    model_plan(frame);
  endfunction

  function automatic void model_commit(map_outcome_e outcome, frame_t frame);
    model_request_commit(outcome, frame);
    if (inflight.size() == 0 || frame != inflight_frame) return;
    if (outcome == COMMIT_LOST) begin
      retry = inflight;
      retry_holds = inflight_holds;
    end else begin
      foreach (inflight[k]) begin
        if (inflight_holds[k]) hold_clear[inflight[k].onu] = 1;
        eqd_table[inflight[k].onu] = inflight[k].eqd;
        push_event(EVT_EQD_UPDATE, int'(inflight[k].onu), rframe_t'(frame), 0);
      end
    end
    inflight.delete();
    inflight_holds.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  map_eqd_t records_seen[$];
  int builds_checked = 0;
  int plans_seen = 0;
  longint build_cycle = 0;
  bit planning = 0;
  int slices_latency = 0;
  int plan_latency = 0;
  window_t opened[frame_t];

  event_t one_events[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (event_data.valid) events.push_back(event_data);
      if (event_all[1].valid && event_all[1].event_type != EVT_EQD_UPDATE)
        one_events.push_back(event_all[1]);
      if (window_plan_valid_all[1])
        check(window_plan_all[1] == window_plan && window_plan_valid, "channel 1 plan differs");
      if (window_plan_valid) begin
        check(want_plan.size() > 0 && window_plan == want_plan[0], $sformatf(
              "window plan %p, expected %p", window_plan, want_plan.size() ? want_plan[0] : '0));
        if (want_plan.size() > 0) void'(want_plan.pop_front());
        if (window_plan.slices.open.valid) opened[window_plan.frame] = window_plan.slices.open;
        plans_seen++;
      end
      if (slices_valid) begin
        check(blocked_onus == want_blocked, "blocked ONUs");
        check(eqd_hold_all[0] == want_hold, "held ONUs");
        check(held_onus_all[0] == want_held, "ONUs of assured holds");
        check(slices_prev == want_prev, $sformatf(
              "slices of T - 1 %p, expected %p", slices_prev, want_prev));
        check(slices_this == want_this, $sformatf(
              "slices of T %p, expected %p", slices_this, want_this));
        check(slices_next == want_next, $sformatf(
              "slices of T + 1 %p, expected %p", slices_next, want_next));
        check(quiet_this == (want_this.tail_end != 0 || want_this.open.valid), "quiet frame flag");
        if (cycle - build_cycle > slices_latency) slices_latency = int'(cycle - build_cycle);
      end

      // Time the slices and the plan of each build. The counters hold every
      // earlier plan at the build start, since a plan may end before the slices.
      if (build_start) begin
        check(deferred_count == 16'(counted_deferred) && forced_count == 16'(counted_forced),
              $sformatf(
              "counters %0d deferred, %0d forced, expected %0d and %0d",
              deferred_count,
              forced_count,
              counted_deferred,
              counted_forced
              ));
        build_cycle <= cycle;
        planning <= 1'b1;
      end else if (planning && g_unit[0].u_dut.u_window.state_q == 0) begin
        planning <= 1'b0;
        if (cycle - build_cycle > plan_latency) plan_latency = int'(cycle - build_cycle);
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
    rx_event.word = window_len_t'($urandom_range(MAX_WINDOW_WORDS - 1));
    rx_event.residual = RESIDUAL_W'(residual);
    if (kind == RX_MATCH) model_residual(onu, frame, residual);
    if (kind == RX_RANGING) push_event(EVT_RANGING_RESULT, int'(onu), frame, int'(rx_event.word));
    if (kind == RX_SILENT_WINDOW) push_event(EVT_RANGING_SILENT, int'(onu), frame, 0);
    @(negedge clk);
    rx_valid = 1'b0;
  endtask

  // Access one EqD entry. A write is refused when the host update queue of the channel already
  // holds EQD_QUEUE_DEPTH updates, and a refused write queues nothing.
  task automatic host_access(bit write, int index, eqd_t value);
    eqd_t expected;
    bit   refuse;
    table_req = '0;
    table_req.valid = 1'b1;
    table_req.write = write;
    table_req.table_id = TBL_EQD;
    table_req.index = 10'(index);
    table_req.wdata = 32'(value);
    expected = eqd_table[onu_t'(index)];
    refuse = write && host_queue.size() == EQD_QUEUE_DEPTH;
    if (write && !refuse) model_host_write(onu_t'(index), value);
    do @(negedge clk); while (!table_rsp.ack);
    check(table_rsp.refused == refuse, $sformatf(
          "EqD %s of ONU %0d refused %0b, expected %0b with %0d host updates queued",
          write ? "write" : "read",
          index,
          table_rsp.refused,
          refuse,
          host_queue.size()
          ));
    if (refuse) host_refusals++;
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

  // Send the channel's fronthaul entries after a swap, or the committed ones
  // after an acceptance, ending with last
  // The ONU of every streamed entry, or a random one of the upper ONUs when negative
  int fronthaul_onu = -1;
  fronthaul_model_t table_entries[$];

  task automatic send_fronthaul(fronthaul_model_t entries[$], bit committed = 0, int extra = 0);
    bit terminator;
    terminator = (entries.size() == 0) || ($urandom_range(1) == 0);
    repeat ($urandom_range(3, 60)) @(negedge clk);
    repeat (extra) @(negedge clk);
    foreach (entries[e]) begin
      fh_entry = '0;
      fh_entry.last = !terminator && (e == entries.size() - 1);
      fh_entry.index = entry_index_t'(e);
      fh_entry.entry.kind = PERIODIC_FRONTHAUL;
      fh_entry.entry.queue = queue_t'($urandom);
      fh_entry.entry.onu = (fronthaul_onu >= 0) ? onu_t'(fronthaul_onu) :
          onu_t'(FRONTHAUL_ONU_FIRST + $urandom_range(NUM_ONUS - 1 - FRONTHAUL_ONU_FIRST));
      fh_entry.entry.period_log2 = PERIOD_LOG2_W'(entries[e].period_log2);
      fh_entry.entry.phase = PHASE_W'(entries[e].phase);
      fh_entry.entry.offset = word_t'(entries[e].offset);
      fh_entry.entry.length = len_t'(entries[e].length);
      fh_entry.head = 10'(entries[e].head);
      fh_valid = !committed;
      fh_commit_valid = committed;
      @(negedge clk);
      fh_valid = 1'b0;
      fh_commit_valid = 1'b0;
      repeat ($urandom_range(1)) @(negedge clk);
    end
    if (terminator) begin
      fh_entry = '0;
      fh_entry.last = 1'b1;
      fh_valid = !committed;
      fh_commit_valid = committed;
      @(negedge clk);
      fh_valid = 1'b0;
      fh_commit_valid = 1'b0;
    end
  endtask

  function automatic fronthaul_model_t random_entry();
    fronthaul_model_t entry;
    entry.offset = $urandom_range(WORDS_PER_FRAME - 1);
    entry.length = 1 + $urandom_range(3000);
    entry.head = $urandom_range(1023);
    entry.period_log2 = $urandom_range(7);
    entry.phase = $urandom_range(127);
    return entry;
  endfunction

  // A region whose footprint runs into the next frame, as in the boundary case
  function automatic fronthaul_model_t crossing_entry();
    return '{offset: 48100, length: 1200, head: 40, period_log2: 0, phase: 0};
  endfunction

  // Pick the fronthaul table of a frame, or none when it keeps the last one
  function automatic bit choose_fronthaul(int k, ref fronthaul_model_t entries[$]);
    entries.delete();
    if (k == 1 || k == 24) begin
      repeat ($urandom_range(1, 4)) entries.push_back(random_entry());
    end else if (k == 58) begin
      // Clear the table so that long windows follow each other undeferred
    end else if (k == 20) begin
      // Fill the table with entries far from the small windows to time the longest walk
      for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
        entries.push_back('{offset: 40000 + e, length: 10, head: 20, period_log2: 0, phase: 0
                          });
      end
    end else if (k == 30) begin
      entries.push_back(crossing_entry());
      entries.push_back('{offset: 10000, length: 500, head: 30, period_log2: 3, phase: 5});
    end else if (k >= 100 && $urandom_range(9) == 0) begin
      repeat ($urandom_range(4)) entries.push_back(random_entry());
      if ($urandom_range(1)) entries.push_back(crossing_entry());
    end else begin
      return 0;
    end
    return 1;
  endfunction

  // Window registers of each part of the run
  task automatic set_windows(int k);
    if (k == 0) begin
      config_value.discovery_period = 8'd5;
      config_value.discovery_offset = 16'd20000;
      config_value.discovery_length = 19'd600;
      config_value.ranging_offset = 16'd30000;
      config_value.ranging_length = 16'd600;
      config_value.max_deferral = 3'd2;
      config_value.drift_margin = 3'd2;
    end else if (k < 30) begin
      if ($urandom_range(15) == 0) config_value.discovery_period = 8'($urandom_range(7));
      if ($urandom_range(15) == 0)
        config_value.discovery_length = ($urandom_range(
            5
        ) == 0) ? '0 : window_len_t'(1 + $urandom_range(
            2000
        ));
      if ($urandom_range(15) == 0) config_value.max_deferral = 3'($urandom_range(1, 3));
    end else if (k == 30) begin
      config_value.discovery_enable = 1'b1;
      config_value.discovery_period = 8'd4;
      config_value.discovery_offset = 16'd200;
      config_value.discovery_length = 19'd2000;
      config_value.max_deferral = 3'd2;
    end else if (k == 60) begin
      config_value.discovery_period = 8'd1;
      config_value.discovery_offset = 16'd20000;
      config_value.discovery_length = 19'd60000;
    end else if (k == 76) begin
      config_value.discovery_period = 8'd2;
      config_value.discovery_offset = 16'd0;
      config_value.discovery_length = 19'(MAX_WINDOW_WORDS);
    end else if (k == 83) begin
      config_value.discovery_offset = 16'd100;
    end else if (k == 90) begin
      config_value.discovery_enable = 1'b0;
      config_value.ranging_offset   = 16'd40000;
      config_value.ranging_length   = 16'd10000;
    end else if (k >= 100) begin
      if ($urandom_range(7) == 0) config_value.discovery_period = 8'($urandom_range(9));
      if ($urandom_range(7) == 0) begin
        case ($urandom_range(
            4
        ))
          0: config_value.discovery_length = '0;
          1: config_value.discovery_length = window_len_t'(1 + $urandom_range(2000));
          2: config_value.discovery_length = window_len_t'(48000 + $urandom_range(40000));
          default: config_value.discovery_length = window_len_t'($urandom_range(MAX_WINDOW_WORDS));
        endcase
      end
      if ($urandom_range(7) == 0) config_value.discovery_offset = word_t'($urandom_range(48599));
      if ($urandom_range(7) == 0) config_value.ranging_offset = word_t'($urandom_range(48599));
      if ($urandom_range(7) == 0)
        config_value.ranging_length = ($urandom_range(5) == 0) ? '0 : len_t'($urandom);
      if ($urandom_range(7) == 0) config_value.max_deferral = 3'($urandom_range(7));
      if ($urandom_range(7) == 0) config_value.drift_margin = 3'($urandom_range(1, 7));
    end
  endtask

  // Write ranging requests as the register block does, refusing them while full
  task automatic request_ranging(int count);
    repeat (count) begin
      check(ranging_full == (requests.size() == RANGING_QUEUE_DEPTH), $sformatf(
            "ranging queue full flag %0b with %0d requests", ranging_full, requests.size()));
      if (ranging_full) begin
        full_seen++;
      end else begin
        ranging_request = 1'b1;
        ranging_onu = onu_t'($urandom);
        requests.push_back('{onu: ranging_onu, planned: 0, frame: '0});
        @(negedge clk);
        ranging_request = 1'b0;
      end
      @(negedge clk);
    end
  endtask

  // Compare the events of each type in order
  task automatic check_events();
    event_type_e kinds[] = '{
        EVT_EQD_UPDATE,
        EVT_RANGING_RESULT,
        EVT_RANGING_SILENT,
        EVT_WINDOW_DEFERRED,
        EVT_WINDOW_FORCED,
        EVT_RANGING_REQUEUED
    };
    int total = 0;
    foreach (kinds[t]) begin
      event_t seen  [$];
      event_t wanted[$];
      seen   = events.find with (item.event_type == kinds[t]);
      wanted = want_events.find with (item.event_type == kinds[t]);
      total += seen.size();
      check(seen.size() == wanted.size(), $sformatf(
            "%s: %0d events, expected %0d", kinds[t].name(), seen.size(), wanted.size()));
      foreach (wanted[k]) begin
        if (k < seen.size() && seen[k] != wanted[k]) begin
          check(0, $sformatf("%s %0d: %p, expected %p", kinds[t].name(), k, seen[k], wanted[k]));
          break;
        end
      end
      $display("events %s: %0d seen, %0d expected", kinds[t].name(), seen.size(), wanted.size());
    end
    check(total == events.size(), "every event has an expected type");
  endtask

  // Compare the channel 1 events with those of channel 0
  task automatic check_channel_one();
    event_t own[$];
    int mismatches = 0;
    own = events.find with (item.event_type != EVT_EQD_UPDATE);
    check(one_events.size() == own.size(), $sformatf(
          "channel 1: %0d events, expected %0d", one_events.size(), own.size()));
    foreach (own[k]) begin
      event_t want;
      want = own[k];
      if (want.event_type == EVT_RANGING_RESULT || want.event_type == EVT_RANGING_SILENT)
        want.data[EVENT_DATA_W-1] = 1'b1;
      if (want.event_type == EVT_WINDOW_DEFERRED || want.event_type == EVT_WINDOW_FORCED)
        want.id = EVENT_ID_W'(1);
      if (k < one_events.size() && one_events[k] != want) mismatches++;
    end
    check(mismatches == 0, $sformatf("channel 1: %0d events differ", mismatches));
    $display("channel 1: %0d window and ranging events compared", one_events.size());
  endtask

  // ---------------------------------------------------------------------------
  // Directed case: a plan sees only requests written before its build start
  // ---------------------------------------------------------------------------

  typedef enum int {
    STEP_NONE,
    STEP_ACCEPT,
    STEP_SWAP
  } commit_step_e;

  frame_t directed_build;
  longint directed_tick;
  bit late_commit = 0;
  frame_t late_frame;

  // Return whether a queued request is planned into the frame
  function automatic bit planned_into(frame_t frame);
    foreach (requests[i]) begin
      if (requests[i].planned && requests[i].frame == frame) return 1;
    end
    return 0;
  endfunction

  // Run one frame: tick, build start two cycles later, ranging writes at the
  // given cycles from the build start, an optional empty fronthaul table, and
  // a normal map of the built frame. A late map commits in the cycle after the
  // next tick, so that its request leaves the queue just after the next build
  // start.
  task automatic directed_frame(int offsets[$], onu_t onus[$], bit empty_table, bit late,
                                commit_step_e step = STEP_NONE);
    directed_tick += FRAME_CYCLES;
    wait_cycle(directed_tick);
    rx_frame   = rx_frame + 1'b1;
    frame_tick = 1'b1;
    @(negedge clk);
    frame_tick = 1'b0;

    // Drive the build start and the writes cycle by cycle. The model plans at
    // the build start before it takes a write of the same cycle.
    for (int c = -1; c <= 400; c++) begin
      build_start = (c == 0);
      ranging_request = 1'b0;
      commit_swap = (c == -1) && (empty_table || step == STEP_SWAP);
      if (c == -1 && step == STEP_ACCEPT) begin
        commit_accepted = 1'b1;
        commit_frame = directed_build + frame_t'(BOOKING_HORIZON + 1);
        config_shadow_value = config_commit;
        model_accept(commit_frame);
      end
      if (c == -1 && step == STEP_SWAP) config_value = config_commit;
      if (c == 0 && step == STEP_SWAP) begin
        commit_accepted = 1'b0;
        model_swap();
      end
      if (c == -1 && late_commit) begin
        commit_valid = 1'b1;
        commit = '{outcome: COMMIT_NORMAL, frame: late_frame};
        model_commit(COMMIT_NORMAL, late_frame);
        late_commit = 0;
      end
      if (c == 0) begin
        build_frame = directed_build;
        model_build(directed_build, rframe_t'(rx_frame));
      end
      foreach (offsets[i]) begin
        if (offsets[i] == c) begin
          check(!ranging_full, "directed request refused while full");
          ranging_request = 1'b1;
          ranging_onu = onus[i];
          requests.push_back('{onu: onus[i], planned: 0, frame: '0});
        end
      end
      @(negedge clk);
      build_start = 1'b0;
      ranging_request = 1'b0;
      commit_valid = 1'b0;
      commit_swap = 1'b0;
      if (c == 0 && empty_table) send_fronthaul(table_entries);
      if (c == 0 && step == STEP_ACCEPT) send_fronthaul(fronthaul_commit, 1'b1);
      if (c == 0 && step == STEP_SWAP) send_fronthaul(fronthaul_commit);
    end

    // Commit the built frame now or after the next tick
    if (late) begin
      late_commit = 1;
      late_frame  = directed_build;
    end else begin
      commit_at(directed_tick + 3400, COMMIT_NORMAL, directed_build);
    end
    directed_build++;
  endtask

  // Check the window opened in frame P of channel 0
  task automatic check_opened(frame_t planned, bit expected, onu_t onu, string label);
    bit ranging;
    string found;
    ranging = opened.exists(planned) && !opened[planned].discovery;
    found   = ranging ? $sformatf("opens ONU %0d", opened[planned].onu) : "opens no ranging window";
    if (expected) begin
      check(ranging && opened[planned].onu == onu, $sformatf(
            "%s: frame %0h %s, expected ONU %0d", label, planned, found, onu));
    end else begin
      check(!opened.exists(planned), $sformatf(
            "%s: frame %0h opens a window, expected none", label, planned));
    end
    $display("directed %s: frame %0h %s", label, planned, found);
  endtask

  // Restart the timeline in the cycle after a map with six EqD updates
  // commits, and read the six entries back once the list is written
  task automatic run_restart_apply();
    onu_t first_onu = onu_t'(DRIFTING + 12);
    int no_offsets[$];
    onu_t no_onus[$];
    for (int o = 0; o < 6; o++) begin
      host_access(1'b1, int'(first_onu) + o, eqd_t'(1000 + 37 * o));
    end
    directed_frame(no_offsets, no_onus, 1'b1, 1'b0);
    timeline_restart = 1'b1;
    model_restart();
    @(negedge clk);
    timeline_restart = 1'b0;
    $display("cycle %0d: restart in the cycle after a commit of six EqD updates", cycle);
    repeat (20) @(negedge clk);
    for (int o = 0; o < 6; o++) host_access(1'b0, int'(first_onu) + o, '0);
  endtask

  // Accept a commit whose table adds a fronthaul entry under every directed
  // ranging window and moves the window. The builds of E - 16 to E - 1 plan
  // their windows on the committed bank, so they defer around the new entry.
  task automatic run_committed_windows();
    int no_offsets[$];
    onu_t no_onus[$];
    int deferred_before;
    config_commit = config_value;
    config_commit.ranging_offset = 16'd30050;
    config_commit.ranging_length = 16'd600;
    config_commit.max_deferral = 3'd2;
    fronthaul_commit.delete();
    fronthaul_commit.push_back('{offset: 30100, length: 200, head: 20, period_log2: 0, phase: 0
                               });
    config_value.max_deferral = 3'd2;
    if (requests.size() <= RANGING_QUEUE_DEPTH - 4) request_ranging(4);
    deferred_before = want_deferred;
    $display("cycle %0d: committed windows, %0d requests queued", cycle, requests.size());
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0, STEP_ACCEPT);
    for (int n = 1; n <= BOOKING_HORIZON; n++) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0, STEP_SWAP);
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    check(want_deferred > deferred_before + 1 && committed_plans > 0,
          "windows at or after E defer around the committed entry");
    $display("cycle %0d: committed windows, %0d plans on the committed bank, %0d deferred", cycle,
             committed_plans, want_deferred - deferred_before);
  endtask

  // Restart the timeline and build on with discovery off
  task automatic start_fresh_timeline();
    repeat (200) @(negedge clk);
    timeline_restart = 1'b1;
    model_restart();
    @(negedge clk);
    timeline_restart = 1'b0;
    config_value.enable = 1'b1;
    config_value.discovery_enable = 1'b0;
  endtask

  // Hold ONU 200, which has a fronthaul entry. Its first large move takes effect at once while
  // no booking exists, its second waits for the booking horizon, and updates behind it of the
  // same ONU stop the build while an update of another ONU goes ahead.
  task automatic run_holds();
    int no_offsets[$];
    onu_t no_onus[$];
    onu_t other;
    int frames;

    start_fresh_timeline();
    fronthaul = '{'{offset: 5000, length: 100, head: 40, period_log2: 0, phase: 0}};
    table_entries = fronthaul;
    fronthaul_onu = HOLD_ONU;
    fh_onus[HOLD_ONU] = 1;
    directed_tick = cycle;
    directed_build = rx_frame + frame_t'(LEAD + 1);
    directed_frame(no_offsets, no_onus, 1'b1, 1'b0);
    $display("cycle %0d: holds, ONU %0d has a fronthaul entry", cycle, HOLD_ONU);

    // No booking exists, so the first move takes effect at once
    fh_idle = 1'b1;
    host_access(1'b1, HOLD_ONU, eqd_t'(int'(eqd_table[HOLD_ONU]) + guard_of(HOLD_ONU) + 5));
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    check(holds.at_once == 1, "a large move without bookings takes effect at once");

    // With bookings the second move waits, the third of the same ONU stops the build,
    // and an update of another ONU written before it goes ahead
    fh_idle = 1'b0;
    other   = onu_t'(HOLD_ONU + 1);
    host_access(1'b1, HOLD_ONU, eqd_t'(int'(eqd_table[HOLD_ONU]) + 2 * guard_of(HOLD_ONU) + 11));
    host_access(1'b1, other, eqd_t'(int'(eqd_table[other]) + 1));
    host_access(1'b1, HOLD_ONU, eqd_t'(int'(eqd_table[HOLD_ONU]) + 1));
    host_access(1'b1, other, eqd_t'(int'(eqd_table[other]) + 2));
    frames = 0;
    while (frames < HOLD_FRAMES && (wait_valid || holds.waited == 0 || host_queue.size() > 0)) begin
      directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
      frames++;
    end
    repeat (2) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    check(holds.waited == 1 && holds.released == 1 && holds.stopped > 0 && host_queue.size() == 0,
          $sformatf(
          "holds: %0d waited, %0d released, %0d stops, %0d host updates left after %0d frames",
          holds.waited,
          holds.released,
          holds.stopped,
          host_queue.size(),
          frames
          ));
    $display("cycle %0d: holds, %0d at once, %0d waited and released after %0d frames, %0d stops",
             cycle, holds.at_once, holds.waited, frames, holds.stopped);
    fh_idle = 1'b1;
    fronthaul_onu = -1;
    table_entries.delete();
  endtask

  // Keep large moves of ONUs with an assured queue in phase off their service frames at k = 4.
  // Moves are held and released k frames later, stay when T + 2k is quiet or eight holds are
  // kept, and a timeline restart drops the held ones.
  task automatic run_assured_holds();
    int no_offsets[$];
    onu_t no_onus[$];
    assured_counts_t earlier;

    start_fresh_timeline();
    interval_log2 = 2'd2;
    quiet_ahead   = '0;
    for (int o = 0; o < 12; o++) assured_phases[ASSURED_ONU+o] = 4'hf;
    table_entries.delete();
    directed_tick  = cycle;
    directed_build = rx_frame + frame_t'(LEAD + 1);
    directed_frame(no_offsets, no_onus, 1'b1, 1'b0);

    // Hold three moves and release them four frames later
    earlier = assured;
    for (int o = 0; o < 3; o++) begin
      host_access(1'b1, ASSURED_ONU + o, eqd_t'(int'(eqd_table[ASSURED_ONU+o]) + guard_of(
                  onu_t'(ASSURED_ONU + o)) + 7));
    end
    for (int n = 0; n < 6; n++) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    check(assured.taken == earlier.taken + 3 && assured.released == earlier.released + 3, $sformatf(
          "assured holds: %0d taken, %0d released, expected 3 of each",
          assured.taken - earlier.taken,
          assured.released - earlier.released
          ));
    $display("cycle %0d: assured holds, %0d taken and released", cycle,
             assured.released - earlier.released);

    // Make the move at once when T + 2k holds a slice
    earlier = assured;
    quiet_ahead[8] = 1'b1;
    host_access(1'b1, ASSURED_ONU + 3, eqd_t'(int'(eqd_table[ASSURED_ONU+3]) + guard_of(
                onu_t'(ASSURED_ONU + 3)) + 9));
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    quiet_ahead = '0;
    check(assured.quiet == earlier.quiet + 1 && assured.taken == earlier.taken,
          "a slice in T + 2k keeps the move in T");
    $display("cycle %0d: assured holds, a slice in T + 2k lets the move go on", cycle);

    // Keep at most eight, so the ninth goes on in T
    earlier = assured;
    for (int o = 0; o < MAX_EQD_PER_FRAME + 2; o++) begin
      host_access(1'b1, ASSURED_ONU + o, eqd_t'(int'(eqd_table[ASSURED_ONU+o]) + guard_of(
                  onu_t'(ASSURED_ONU + o)) + 11));
    end
    for (int n = 0; n < 7; n++) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    check(assured.taken == earlier.taken + MAX_EQD_PER_FRAME && assured.limit > earlier.limit,
          $sformatf(
          "assured holds: %0d taken, %0d at the limit",
          assured.taken - earlier.taken,
          assured.limit - earlier.limit
          ));
    $display("cycle %0d: assured holds, %0d taken, %0d went on at the limit", cycle,
             assured.taken - earlier.taken, assured.limit - earlier.limit);

    // Drop held moves at a timeline restart
    earlier = assured;
    for (int o = 0; o < 2; o++) begin
      host_access(1'b1, ASSURED_ONU + o, eqd_t'(int'(eqd_table[ASSURED_ONU+o]) + guard_of(
                  onu_t'(ASSURED_ONU + o)) + 13));
    end
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    start_fresh_timeline();
    directed_tick  = cycle;
    directed_build = rx_frame + frame_t'(LEAD + 1);
    directed_frame(no_offsets, no_onus, 1'b1, 1'b0);
    for (int n = 0; n < 5; n++) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    check(
        assured.taken == earlier.taken + 2 && assured.dropped == earlier.dropped + 2 &&
          assured.released == earlier.released,
        "a timeline restart drops the assured holds");
    $display("cycle %0d: assured holds, %0d dropped by a restart", cycle,
             assured.dropped - earlier.dropped);
    interval_log2 = '0;
  endtask

  // Fill the host update queue with one write per ONU between two builds. Further writes are
  // refused and change nothing, a build makes room for the updates it takes, and every queued
  // update is sent, eight a build.
  task automatic run_queue_full();
    int no_offsets[$];
    onu_t no_onus[$];
    int refusals_before;
    int frames;

    start_fresh_timeline();
    interval_log2 = 2'd3;
    quiet_ahead   = '0;
    foreach (fh_onus[o]) fh_onus[o] = 0;
    table_entries.delete();
    directed_tick  = cycle;
    directed_build = rx_frame + frame_t'(LEAD + 1);
    directed_frame(no_offsets, no_onus, 1'b1, 1'b0);
    $display("cycle %0d: full queue, %0d host writes between two builds", cycle,
             EQD_QUEUE_DEPTH + REFUSED_WRITES);

    // Take one write per ONU, then refuse second values of the first ONUs
    refusals_before = host_refusals;
    for (int o = 0; o < EQD_QUEUE_DEPTH; o++) begin
      host_access(1'b1, o % NUM_ONUS, eqd_t'(5000 + 3 * o));
    end
    check(host_queue.size() == EQD_QUEUE_DEPTH && host_refusals == refusals_before, $sformatf(
          "full queue: %0d writes refused while filling", host_refusals - refusals_before));
    for (int o = 0; o < REFUSED_WRITES; o++) host_access(1'b1, o, eqd_t'(9000 + o));
    check(host_refusals == refusals_before + REFUSED_WRITES, $sformatf(
          "full queue: %0d of %0d writes refused", host_refusals - refusals_before, REFUSED_WRITES
          ));
    host_access(1'b0, 0, '0);

    // A build takes eight updates, so eight more writes fit and the ninth is refused
    directed_tick = cycle;
    directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    refusals_before = host_refusals;
    for (int o = 0; o <= MAX_EQD_PER_FRAME; o++) begin
      host_access(1'b1, REFUSED_WRITES + o, eqd_t'(7000 + o));
    end
    check(host_refusals == refusals_before + 1, $sformatf(
          "full queue: %0d writes refused after a build took %0d updates",
          host_refusals - refusals_before,
          MAX_EQD_PER_FRAME
          ));

    // Send every queued update
    directed_tick = cycle;
    frames = 0;
    while (host_queue.size() > 0 && frames < QUEUE_FRAMES) begin
      directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
      frames++;
    end
    check(host_queue.size() == 0, $sformatf(
          "full queue: %0d host updates left after %0d builds", host_queue.size(), frames));
    for (int o = 0; o < REFUSED_WRITES + MAX_EQD_PER_FRAME + 1; o++) host_access(1'b0, o, '0);
    $display("cycle %0d: full queue sent in %0d builds, %0d writes refused", cycle, frames + 1,
             REFUSED_WRITES + 1);
    interval_log2 = '0;
  endtask

  task automatic run_directed();
    int frames;
    int unplanned;
    bit drained;
    frame_t first;
    onu_t first_onus[$];
    onu_t late_onus[$];
    int first_offsets[$];
    int late_offsets[$];
    int no_offsets[$];
    onu_t no_onus[$];

    // Start a fresh timeline with discovery off and no fronthaul entries
    start_fresh_timeline();
    config_value.ranging_offset = 16'd30000;
    config_value.ranging_length = 16'd600;
    fronthaul.delete();
    directed_tick  = cycle;
    directed_build = rx_frame + frame_t'(LEAD + 1);
    run_restart_apply();
    directed_tick  = cycle;
    directed_build = rx_frame + frame_t'(LEAD + 1);
    $display("cycle %0d: directed case, %0d requests queued", cycle, requests.size());

    // Queue two requests, plan every request and drain the queue to 12 until
    // the next frame built holds a planned request and the last planned window
    // leaves room for a new window at the next plan
    if (requests.size() <= RANGING_QUEUE_DEPTH - 2) request_ranging(2);
    frames  = 0;
    drained = 0;
    while (!drained && frames < DRAIN_FRAMES) begin
      directed_frame(no_offsets, no_onus, frames == 0, 1'b0);
      frames++;
      unplanned = 0;
      foreach (requests[i]) unplanned += !requests[i].planned;
      drained = unplanned == 0 && requests.size() <= 12 && planned_into(directed_build) &&
          (!last_valid ||
           $signed(directed_build + frame_t'(BOOKING_HORIZON) - last_frame) >= WINDOW_SPACING);
    end
    check(drained, $sformatf(
          "directed case: %0d requests and %0d unplanned after %0d frames",
          requests.size(),
          unplanned,
          frames
          ));
    $display("cycle %0d: directed case drained in %0d frames", cycle, frames);

    // Write one request the cycle before a build start, then, five builds later when the
    // spacing allows the next window, three at and after that build start. The map of the
    // first build commits late, so its request leaves the queue just after the second build
    // start. Each later window waits for the spacing after the one before.
    first = directed_build;
    first_offsets = '{-1};
    first_onus = '{onu_t'(201)};
    late_offsets = '{0, 5, 400};
    late_onus = '{onu_t'(202), onu_t'(203), onu_t'(204)};
    directed_frame(first_offsets, first_onus, 1'b0, 1'b1);
    repeat (WINDOW_SPACING - 1) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    directed_frame(late_offsets, late_onus, 1'b0, 1'b0);
    repeat (3 * WINDOW_SPACING + 1) directed_frame(no_offsets, no_onus, 1'b0, 1'b0);
    wait_cycle(directed_tick + FRAME_CYCLES);

    first = first + frame_t'(BOOKING_HORIZON);
    check_opened(first, 1'b1, onu_t'(201), "written the cycle before");
    for (int n = 1; n < WINDOW_SPACING; n++) begin
      check_opened(first + frame_t'(n), 1'b0, '0, "spacing after a directed window");
    end
    check_opened(first + frame_t'(WINDOW_SPACING), 1'b0, '0, "written at and after");
    check_opened(first + frame_t'(WINDOW_SPACING + 1), 1'b1, onu_t'(202),
                 "written at the build start");
    for (int n = WINDOW_SPACING + 2; n <= 2 * WINDOW_SPACING; n++) begin
      check_opened(first + frame_t'(n), 1'b0, '0, "spacing after the second window");
    end
    check_opened(first + frame_t'(2 * WINDOW_SPACING + 1), 1'b1, onu_t'(203),
                 "written 5 cycles after");
    check_opened(first + frame_t'(3 * WINDOW_SPACING + 1), 1'b1, onu_t'(204),
                 "written 400 cycles after");
  endtask

  initial begin
    int seed;
    frame_t next_build;
    bit building;
    frame_t lost_frame;
    bit lost_due;
    int accesses;
    fronthaul_model_t entries[$];
    bit new_table;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    assured_stream = seed ^ 32'h5a5a_0001;

    rst_n = 1'b0;
    frame_tick = 1'b0;
    timeline_restart = 1'b0;
    build_start = 1'b0;
    build_frame = '0;
    ranging_request = 1'b0;
    ranging_onu = '0;
    fh_valid = 1'b0;
    fh_commit_valid = 1'b0;
    fh_entry = '0;
    commit_accepted = 1'b0;
    commit_frame = '0;
    commit_swap = 1'b0;
    commit_valid = 1'b0;
    commit = '0;
    rx_valid = 1'b0;
    rx_event = '0;
    table_req = '0;
    rx_frame = FIRST_RX_FRAME - 1;
    config_value = '0;
    config_value.filter_count = 4'd3;
    config_shadow_value = '0;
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
    for (int o = 0; o < DRIFTING + 12; o++) assured_phases[o] = 4'(assured_draw(15));
    lost_due   = 0;
    building   = 0;
    next_build = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_rng: %0d frames of %0d cycles, seed %0d", FRAMES, FRAME_CYCLES, seed);

    for (int k = 0; k < FRAMES; k++) begin
      longint tick;
      tick = FIRST_TICK + longint'(k) * FRAME_CYCLES;

      // Change the configuration at the tick, as the register block does
      wait_cycle(tick - 1);
      if (k == 0 || (k > 100 && $urandom_range(29) == 0)) begin
        config_value.enable = 1'b1;
      end else if (k > 100 && $urandom_range(39) == 0) begin
        config_value.enable = 1'b0;
      end
      begin
        bit was;
        was = config_value.discovery_enable;
        if (k == 2 || (k < 30 && $urandom_range(19) == 0) || (k > 100 && $urandom_range(9) == 0))
          config_value.discovery_enable = (k == 2) ? 1'b1 : !was;
        set_windows(k);
        if (config_value.discovery_enable && !was) armed = 1;
      end
      if ($urandom_range(15) == 0) config_value.filter_count = 4'(1 + $urandom_range(4));

      // Vary the interval and the quiet frames ahead of the assured holds
      if (assured_draw(9) == 0) interval_log2 = 2'(assured_draw(3));
      quiet_ahead = (assured_draw(3) == 0) ? 9'(assured_draw(511)) : '0;
      new_table   = choose_fronthaul(k, entries);
      if (new_table) fronthaul = entries;
      @(negedge clk);

      // Tick, then the build two cycles later
      rx_frame   = FIRST_RX_FRAME + frame_t'(k);
      frame_tick = 1'b1;
      if (config_value.enable && !building) begin
        building   = 1;
        next_build = rx_frame + LEAD;
      end else if (!config_value.enable) begin
        building = 0;
      end
      @(negedge clk);
      frame_tick  = 1'b0;
      commit_swap = new_table;
      if (lost_due) begin
        commit_valid = 1'b1;
        commit = '{outcome: COMMIT_LOST, frame: lost_frame};
        model_commit(COMMIT_LOST, lost_frame);
        lost_due = 0;
      end
      @(negedge clk);
      commit_valid = 1'b0;
      commit_swap  = 1'b0;
      if (building) begin
        build_start = 1'b1;
        build_frame = next_build;
        model_build(next_build, rframe_t'(rx_frame));
        next_build++;
      end
      @(negedge clk);
      build_start = 1'b0;

      // The fronthaul stream of a swap at this tick runs beside the build, once
      // more than 512 cycles after the build start
      if (new_table) send_fronthaul(entries, 1'b0, (k == 30 || k == 58) ? LATE_STREAM : 0);

      // Receiver results for bursts of this frame and a few late ones of the last
      wait_cycle(tick + 1200);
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
      if ($urandom_range(5) == 0) begin
        send_rx(RX_SILENT_WINDOW, onu_t'($urandom), rframe_t'(rx_frame), 0);
      end
      if ($urandom_range(3) == 0) begin
        send_rx(RX_MISSING, onu_t'($urandom_range(DRIFTING - 1)), rframe_t'(rx_frame), 3);
      end

      // Host accesses and ranging requests
      wait_cycle(tick + 2800);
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
      if (k >= 66 && k < 100) request_ranging(3);
      else if ($urandom_range(2) == 0) request_ranging(1);

      // Map outcome of this build
      if (building) begin
        int pick;
        pick = $urandom_range(9);
        if (pick < 6) begin
          commit_at(tick + 3400, COMMIT_NORMAL, next_build - 1);
        end else if (pick < 8) begin
          commit_at(tick + 3400, COMMIT_FALLBACK, next_build - 1);
        end else begin
          lost_due   = 1;
          lost_frame = next_build - 1;
        end
      end

      // A timeline restart between frames, once with planned requests and then at random
      if (k == 97 || (k > 100 && $urandom_range(24) == 0)) begin
        wait_cycle(tick + 3600);
        timeline_restart = 1'b1;
        model_restart();
        lost_due = 0;
        building = 0;
        @(negedge clk);
        timeline_restart = 1'b0;
        $display("cycle %0d: timeline restart", cycle);
      end
      if (k % 15 == 14)
        $display(
            "cycle %0d: %0d frames, %0d builds checked, %0d plans seen",
            cycle,
            k + 1,
            builds_checked,
            plans_seen
        );
    end

    quiet_ahead = '0;
    run_directed();
    run_committed_windows();
    run_holds();
    run_assured_holds();
    run_queue_full();
    repeat (FRAME_CYCLES) @(negedge clk);

    // Final host reads of every ONU that ever drifted
    for (int o = 0; o < DRIFTING + 12; o++) host_access(1'b0, o, '0);

    check(want_plan.size() == 0, $sformatf("%0d window plans never seen", want_plan.size()));
    check_events();
    check_channel_one();
    check(completions > 20 && blocked_total > 0 && retried > 0, "every EqD feature was exercised");
    check(discovery_windows > 0 && ranging_windows > 0, "discovery and ranging windows planned");
    check(windows_by_frames[1] > 0 && windows_by_frames[2] > 0 && windows_by_frames[6] > 0,
          "windows of 1, 2 and 6 frames planned");
    check(waits > 0 && shared_frames > 0, "waiting and back-to-back windows");
    check(spacing_waits > 0, "directed windows waiting for the spacing");
    check(deferred_windows > 0 && forced_by_crossing > 0, "deferral then forcing at a crossing");
    check(full_seen > 0, "ranging queue full");
    check(requeued_fallback > 0 && requeued_lost > 0 && requeued_restart > 0,
          "requeue on fallback, lost map and restart");
    check(plan_latency < CORE_CYCLES_PER_FRAME, "plan done within a frame");
    $display("builds %0d, filter completions %0d, blocked %0d, retried %0d", builds_checked,
             completions, blocked_total, retried);
    $display(
        "assured holds: %0d taken, %0d released, %0d kept by a slice, %0d at the limit, %0d dropped",
        assured.taken, assured.released, assured.quiet, assured.limit, assured.dropped);
    $display("windows: %0d discovery, %0d ranging, %0d plans seen", discovery_windows,
             ranging_windows, plans_seen);
    $display("windows by frames covered: 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7:%0d",
             windows_by_frames[1], windows_by_frames[2], windows_by_frames[3], windows_by_frames[4],
             windows_by_frames[5], windows_by_frames[6], windows_by_frames[7]);
    $display("waits %0d, shared frames %0d, deferred %0d, forced %0d (%0d by a crossing entry)",
             waits, shared_frames, deferred_windows, forced_windows, forced_by_crossing);
    $display("waits for the spacing beside a directed window %0d", spacing_waits);
    $display("requeued %0d fallback, %0d lost, %0d restart, queue full %0d times",
             requeued_fallback, requeued_lost, requeued_restart, full_seen);
    $display("longest slices latency %0d cycles, longest plan %0d cycles", slices_latency,
             plan_latency);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * (FIRST_TICK + (FRAMES + DRAIN_FRAMES + DIRECTED_FRAMES + HOLD_FRAMES + QUEUE_FRAMES + 10) *
           FRAME_CYCLES));
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
