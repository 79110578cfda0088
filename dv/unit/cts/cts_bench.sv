// Cooperative path bench for one build

module cts_bench
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2
) (
    input  logic start_i,
    output logic done_o,
    output logic abort_o,
    output int   passed_o,
    output int   failed_o,
    output int   latency_o
);

  `include "cts_model.svh"

  localparam int LEAD = 4;
  localparam int LATENCY_LIMIT = 64;
  localparam int INSERTION_LIMIT = 2_000;
  localparam int STALL_LIMIT = 2_000;
  localparam longint RUN_LIMIT = 200_000;
  localparam longint EPOCH_NS = 64'd1_700_000_000 * 64'd1_000_000_000;
  localparam real NS_PER_WORD = 2.572016460905;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  config_t config_active = '0;
  snapshot_t snapshot = '0;
  logic snapshot_update = 1'b0;
  logic step_pending = 1'b0;
  logic timeline_restart = 1'b0;
  frame_t rx_frame = '0;
  logic commit_accepted = 1'b0;
  frame_t commit_frame = '0;
  logic commit_swap = 1'b0;
  logic coop_valid = 1'b0;
  logic coop_ready;
  logic [63:0] coop_data = '0;
  logic coop_last = 1'b0;
  logic verdict_valid;
  logic verdict_ready = 1'b1;
  logic [63:0] verdict_data;
  logic verdict_last;
  logic [NUM_CHANNELS-1:0] fh_entry_valid = '0;
  fh_entry_t fh_entry[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] window_plan_valid = '0;
  window_plan_t window_plan[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] seal_valid = '0;
  frame_t seal_frame[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] booking_request = '0;
  booking_ref_t booking_ref[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] booking_response;
  len_t booking_words[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] booking_lost_valid = '0;
  logic [NUM_CHANNELS-1:0] booking_lost_ready;
  booking_ref_t booking_lost[NUM_CHANNELS];
  logic fh_query = 1'b0;
  queue_t fh_query_queue = '0;
  logic [LEN_W:0] fh_debit_words;
  logic fh_mirror_valid = 1'b0;
  fh_mirror_t fh_mirror = '0;
  logic miss_valid;
  logic miss_ready = 1'b1;
  queue_t miss_queue;
  table_req_t table_req = '0;
  table_rsp_t table_rsp;
  event_t event_bus;
  logic [NUM_ONUS-1:0] eqd_hold[NUM_CHANNELS] = '{default: '0};
  logic fh_idle;

  elw_cts #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .config_i            (config_active),
      .snapshot_i          (snapshot),
      .snapshot_update_i   (snapshot_update),
      .step_pending_i      (step_pending),
      .timeline_restart_i  (timeline_restart),
      .rx_frame_i          (rx_frame),
      .commit_accepted_i   (commit_accepted),
      .commit_frame_i      (commit_frame),
      .commit_swap_i       (commit_swap),
      .s_coop_tvalid_i     (coop_valid),
      .s_coop_tready_o     (coop_ready),
      .s_coop_tdata_i      (coop_data),
      .s_coop_tlast_i      (coop_last),
      .m_verdict_tvalid_o  (verdict_valid),
      .m_verdict_tready_i  (verdict_ready),
      .m_verdict_tdata_o   (verdict_data),
      .m_verdict_tlast_o   (verdict_last),
      .fh_entry_valid_i    (fh_entry_valid),
      .fh_entry_i          (fh_entry),
      .window_plan_valid_i (window_plan_valid),
      .window_plan_i       (window_plan),
      .eqd_hold_i          (eqd_hold),
      .fh_idle_o           (fh_idle),
      .seal_valid_i        (seal_valid),
      .seal_frame_i        (seal_frame),
      .booking_request_i   (booking_request),
      .booking_ref_i       (booking_ref),
      .booking_response_o  (booking_response),
      .booking_words_o     (booking_words),
      .booking_lost_valid_i(booking_lost_valid),
      .booking_lost_ready_o(booking_lost_ready),
      .booking_lost_i      (booking_lost),
      .fh_query_i          (fh_query),
      .fh_query_queue_i    (fh_query_queue),
      .fh_debit_words_o    (fh_debit_words),
      .fh_mirror_valid_i   (fh_mirror_valid),
      .fh_mirror_i         (fh_mirror),
      .miss_valid_o        (miss_valid),
      .miss_ready_i        (miss_ready),
      .miss_queue_o        (miss_queue),
      .table_req_i         (table_req),
      .table_rsp_o         (table_rsp),
      .event_o             (event_bus)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------

  typedef struct {
    cts_model::request_t request;
    longint last_cycle;
    bit check_latency;
    bit check_counted;
    bit race;
  } sent_t;

  cts_model model;
  frame_slices_t planned[2][longint];
  longint windows_end[2];
  cts_model::region_t table_regions[2][$];
  periodic_entry_t tables[2][$];
  int fh_queues[$];
  int mirror_credit[int];

  sent_t pending[$];
  int next_tag = 1;
  int passed = 0;
  int failed = 0;
  int latency_max = 0;
  int counted_max = 0;

  // Stalled verdict cycles up to and including each cycle, in a ring
  localparam int STALL_RING = 65536;
  longint stall_total = 0;
  longint stalls_through[STALL_RING];

  // Latest change of the blocked bits at the inputs, and the port after it
  longint change_cycle = -1;
  longint reopen_cycle = -1;
  logic [MARGIN_W-1:0] margin_seen = '0;
  int insertion_max = 0;
  longint offered_at[int];
  longint inserted_at[int];
  verdict_rec_t offered;
  int verdicts_seen = 0;
  bit backpressure = 0;
  bit random_miss_ready = 0;
  longint frame_now = 1000;
  longint snapshot_ns = 0;
  int step_count = 0;
  int trim = 0;

  // Outcome of the latest verdicts
  bit race_seen;
  verdict_rec_t race_verdict;
  longint race_inserted;
  verdict_rec_t last_verdict;
  int stalled_beats = 0;
  int closed_cycles = 0;
  int retries = 0;
  int reasons[int];

  // Misses and events seen at the ports
  int port_misses[int];
  int event_misses[int];
  int event_lost[int];
  int event_frames[string];
  int unexpected_events = 0;
  event_t event_log[$];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed++;
      $display("[%0d ch] FAIL at cycle %0d: %s", NUM_CHANNELS, cycle, what);
    end
  endfunction

  function automatic int count_of(int table_[int], int queue);
    return table_.exists(queue) ? table_[queue] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Compare each verdict with the model as it leaves the port. Note first
  // when each booking is written and when each verdict beat is first offered.
  always @(posedge clk) begin
    if (rst_n && u_dut.u_store.admit) begin
      inserted_at[int'(u_dut.u_store.decide_request_q.tag)] = cycle;
    end
    offered = verdict_rec_t'(verdict_data);
    if (rst_n && verdict_valid && !offered_at.exists(int'(offered.tag))) begin
      offered_at[int'(offered.tag)] = cycle;
    end
    if (rst_n && verdict_valid && verdict_ready) begin
      verdict_rec_t got;
      verdict_rec_t want;
      sent_t sent;
      cts_model::region_t region;
      longint frame;
      int position;
      int latency;
      int insertion;

      got = verdict_rec_t'(verdict_data);
      last_verdict = got;
      reasons[int'(got.reason)] = count_of(reasons, int'(got.reason)) + 1;
      position = -1;
      foreach (pending[i]) begin
        if ((pending[i].request.tag == int'(got.tag)) && (position < 0)) position = i;
      end
      verdicts_seen++;
      check(verdict_last, "verdict without tlast");
      if (position < 0) begin
        check(0, $sformatf("verdict for unknown tag %0d", got.tag));
      end else begin
        sent = pending[position];
        check(position == 0, $sformatf("verdict for tag %0d out of order", got.tag));
        pending.delete(position);
        latency = int'(cycle - sent.last_cycle);

        // Count to the verdict cycle without the cycles the port stalled a verdict
        if (sent.check_counted) begin
          longint first;
          int counted;
          first = offered_at[int'(got.tag)];
          counted = int'((first - sent.last_cycle) -
              (stalls_through[(first - 1) % STALL_RING] -
               stalls_through[sent.last_cycle % STALL_RING]));
          if (counted > counted_max) counted_max = counted;
          check(counted <= LATENCY_LIMIT, $sformatf(
                "verdict %0d cycles after arrival without stalled cycles, tag %0d", counted, got.tag
                ));
        end
        if (sent.check_latency) begin
          if (latency > latency_max) latency_max = latency;
          check(latency <= LATENCY_LIMIT, $sformatf(
                "verdict latency %0d for tag %0d", latency, got.tag));
        end
        if (got.admit) begin
          check(inserted_at.exists(int'(got.tag)
                ) && (inserted_at[int'(got.tag)] < offered_at[int'(got.tag)]), $sformatf(
                "tag %0d: booking not written before its verdict was offered", got.tag));
          insertion = inserted_at.exists(int'(got.tag)) ?
              int'(inserted_at[int'(got.tag)] - sent.last_cycle) : INSERTION_LIMIT + 1;
          if (insertion > insertion_max) insertion_max = insertion;
          check(insertion <= INSERTION_LIMIT, $sformatf(
                "insertion %0d cycles after arrival for tag %0d", insertion, got.tag));
        end
        if (sent.race) begin
          race_inserted = inserted_at.exists(int'(got.tag)) ? inserted_at[int'(got.tag)] : -1;
        end
        inserted_at.delete(int'(got.tag));
        if (sent.race) begin
          race_seen = 1;
          race_verdict = got;
        end else begin
          // A request in flight at a change whose choice comes after it is refused
          model.changing = (change_cycle >= 0) && (sent.last_cycle <= change_cycle) &&
              (offered_at[int'(got.tag)] - 2 > change_cycle);
          want = model.evaluate(sent.request, region, frame);
          model.changing = 0;
          check(got == want, $sformatf(
                {
                  "tag %0d queue %0d: got admit %0d reason %0d ch %0d frame %0d word %0d, ",
                  "want admit %0d reason %0d ch %0d frame %0d word %0d"
                },
                got.tag,
                got.queue,
                got.admit,
                got.reason,
                got.channel,
                got.frame,
                got.start_word,
                want.admit,
                want.reason,
                want.channel,
                want.frame,
                want.start_word
                ));
          if (want.admit) model.book(region, frame, sent.request.bytes);
        end
        offered_at.delete(int'(got.tag));
      end
    end
  end

  // Note stalled verdict cycles, changes of the margin or plans, and beats
  // taken between a change and the reopening of the port
  always @(posedge clk) begin
    bit plan_near;
    frame_t ahead;
    plan_near = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ahead = window_plan[c].frame - rx_frame;
      if (window_plan_valid[c] && (ahead <= 32'(BOOKING_HORIZON + 1))) plan_near = 1;
    end
    if (rst_n && verdict_valid && !verdict_ready) stall_total++;
    stalls_through[cycle%STALL_RING] = stall_total;
    if (rst_n && ((config_active.drift_margin != margin_seen) || plan_near)) begin
      change_cycle = cycle;
      reopen_cycle = -1;
    end
    margin_seen = config_active.drift_margin;
    if (rst_n && (change_cycle >= 0) && (cycle > change_cycle) && (reopen_cycle < 0) &&
        coop_ready) begin
      reopen_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && coop_valid && !coop_ready) stalled_beats++;
    if (rst_n && u_dut.u_store.retry) retries++;
    if (rst_n && miss_valid && miss_ready) begin
      port_misses[int'(miss_queue)] = count_of(port_misses, int'(miss_queue)) + 1;
    end
    if (rst_n && event_bus.valid) begin
      event_log.push_back(event_bus);
      if (event_bus.event_type == EVT_DEADLINE_MISS) begin
        string key;
        key = $sformatf("%0d@%0d", event_bus.id, event_bus.frame);
        event_misses[int'(event_bus.id)] = count_of(event_misses, int'(event_bus.id)) + 1;
        event_frames[key] = (event_frames.exists(key) ? event_frames[key] : 0) + 1;
      end else if (event_bus.event_type == EVT_BOOKING_LOST) begin
        event_lost[int'(event_bus.id)] = count_of(event_lost, int'(event_bus.id)) + 1;
      end else begin
        unexpected_events++;
      end
    end
  end

  // Stop the bench when a request beat waits too long or the run overstays
  int stall_run = 0;
  int stall_max = 0;
  longint run_cycles = 0;
  bit aborted = 0;

  assign abort_o = aborted;

  always @(posedge clk) begin
    if (start_i && !done_o && !aborted) begin
      run_cycles++;
      if (rst_n && coop_valid && !coop_ready) begin
        stall_run++;
        if (stall_run > stall_max) stall_max = stall_run;
      end else begin
        stall_run = 0;
      end
      if (stall_run > STALL_LIMIT) begin
        check(0, $sformatf("watchdog: request beat waited %0d cycles for tready", stall_run));
        aborted = 1;
      end else if (run_cycles > RUN_LIMIT) begin
        check(0, $sformatf("watchdog: bench still running after %0d cycles", run_cycles));
        aborted = 1;
      end
    end
  end

  always @(negedge clk) begin
    verdict_ready <= backpressure ? ($urandom_range(0, 9) < 3) : 1'b1;
    miss_ready <= random_miss_ready ? ($urandom_range(0, 1) == 1) : 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Time of day of a word, from a fixed epoch at the nominal rate
  function automatic longint time_of(longint frame, longint word);
    return EPOCH_NS + frame * 125_000 + longint'($rtoi(real'(word) * NS_PER_WORD));
  endfunction

  task automatic publish_snapshot(longint frame, longint word, bit valid, int steps);
    snapshot_t s;
    s = '0;
    snapshot_ns = time_of(frame, word);
    s.valid = valid;
    s.step_count = STEP_COUNT_W'(steps);
    s.frame = frame_t'(frame);
    s.word = word_t'(word);
    s.seconds = SEC_W'(snapshot_ns / 1_000_000_000);
    s.nanoseconds = NS_W'(snapshot_ns % 1_000_000_000);
    s.trim = trim;
    @(negedge clk);
    snapshot = s;
    snapshot_update = 1'b1;
    model.take_snapshot(s);
    @(negedge clk);
    snapshot_update = 1'b0;
  endtask

  task automatic set_rx_frame(longint frame);
    @(negedge clk);
    rx_frame = frame_t'(frame);
    model.tick(frame);
    frame_now = frame;
  endtask

  // Guard, preamble and delimiter words of an ONU's profile
  function automatic int head_of(int onu);
    return 20 + ((onu * 13) % 200);
  endfunction

  // Open a quiet window and send the whole slices of every frame it covers,
  // one frame per beat. A window that would overlap an earlier one is left out.
  function automatic bit window_fits(int c, longint frame, int start);
    return (frame * cts_model::FRAME_WORDS + start) >= windows_end[c];
  endfunction

  task automatic open_window(int c, longint frame, int start, int length, int onu = 0);
    longint low = frame * cts_model::FRAME_WORDS + start;
    longint high = low + length;

    if (!window_fits(c, frame, start)) begin
      $display("[%0d ch]   window at frame %0d word %0d skipped, it overlaps an earlier one",
               NUM_CHANNELS, frame, start);
      return;
    end
    windows_end[c] = high;
    for (longint g = frame; g * cts_model::FRAME_WORDS < high; g++) begin
      frame_slices_t s;
      longint base = g * cts_model::FRAME_WORDS;
      longint stop = (high - base < cts_model::FRAME_WORDS) ? high - base : cts_model::FRAME_WORDS;

      s = planned[c].exists(g) ? planned[c][g] : '0;
      if (g == frame) begin
        s.open.valid = 1'b1;
        s.open.discovery = (onu == 0);
        s.open.onu = onu_t'(onu);
        s.open.start = word_t'(start);
        s.open.length = window_len_t'(length);
        s.open_end = word_t'(stop);
      end else begin
        s.tail_end = word_t'(stop);
      end
      planned[c][g] = s;
      @(negedge clk);
      window_plan_valid[c] = 1'b1;
      window_plan[c] = '{frame: frame_t'(g), slices: s};
      model.plan(c, g, s);
    end
    @(negedge clk);
    window_plan_valid[c] = 1'b0;
  endtask

  // Wait until every verdict has come back and the store is idle
  task automatic settle();
    int guard = 0;
    while ((pending.size() != 0) && (guard < 20000)) begin
      @(posedge clk);
      guard++;
    end
    check(pending.size() == 0, "verdicts outstanding");
    cycles(4);
  endtask

  // Wait for the sequencer to finish its work and reopen the request port
  task automatic wait_open();
    int guard = 0;
    @(negedge clk);
    while (!coop_ready && (guard < 20000)) begin
      @(negedge clk);
      guard++;
    end
    check(coop_ready, "request port stays closed");
    closed_cycles = guard;
  endtask

  // Commit new tables: swap, then stream the fronthaul entries of each channel
  task automatic commit_tables(periodic_entry_t fresh[2][$]);
    cts_model::region_t regions[2][$];
    int streams[2][$];

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      tables[c] = fresh[c];
      foreach (fresh[c][i]) begin
        if (fresh[c][i].kind == PERIODIC_FRONTHAUL) begin
          regions[c].push_back('{channel: c, index: i, entry: fresh[c][i],
                               head: head_of(int'(fresh[c][i].onu))});
          streams[c].push_back(i);
        end
      end
    end
    table_regions = regions;

    @(negedge clk);
    commit_swap = 1'b1;
    @(negedge clk);
    commit_swap = 1'b0;
    commit_accepted = 1'b0;
    cycles(3);
    model.commit(regions);

    // Stream both channels at once, with a gap now and then
    for (int beat = 0; beat < 130; beat++) begin
      bit any = 0;
      @(negedge clk);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        fh_entry_valid[c] = 1'b0;
        if (beat < streams[c].size()) begin
          fh_entry_valid[c] = 1'b1;
          fh_entry[c] = '{
              last: (beat == streams[c].size() - 1),
              index: entry_index_t'(streams[c][beat]),
              entry: fresh[c][streams[c][beat]],
              head: 10'(head_of(int'(fresh[c][streams[c][beat]].onu)))
          };
          any = 1;
        end else if ((beat == 0) && (streams[c].size() == 0)) begin
          fh_entry_valid[c] = 1'b1;
          fh_entry[c] = '{last: 1'b1, index: '0, entry: '0, head: '0};
          any = 1;
        end
      end
      if (!any) break;
    end
    @(negedge clk);
    fh_entry_valid = '0;
    wait_open();
    $display("[%0d ch]   request port reopened %0d cycles after the commit stream", NUM_CHANNELS,
             closed_cycles);
  endtask

  // Accept a commit that takes effect at frame E
  task automatic accept_commit(longint effective);
    @(negedge clk);
    commit_accepted = 1'b1;
    commit_frame = frame_t'(effective);
    model.accept(effective);
  endtask

  // Allocator final sweep: one query per cycle, each answered two cycles
  // later, and the credits after hold more cycles
  task automatic final_sweep(int hold = 0);
    int expected[$];
    int queues  [$];

    queues = fh_queues;
    for (int i = 0; i < queues.size() + 2; i++) begin
      @(negedge clk);
      fh_query = i < queues.size();
      if (i < queues.size()) begin
        fh_query_queue = queue_t'(queues[i]);
        expected.push_back(model.query(queues[i]));
      end
      if (i >= 2) begin
        check(int'(fh_debit_words) == expected[i-2], $sformatf(
              "debit of queue %0d: got %0d want %0d", queues[i-2], fh_debit_words, expected[i-2]));
      end
    end
    @(negedge clk);
    fh_query = 1'b0;
    cycles(hold);
    foreach (queues[i]) begin
      int credit = mirror_credit.exists(queues[i]) ? mirror_credit[queues[i]] : 30000;
      @(negedge clk);
      fh_mirror_valid = 1'b1;
      fh_mirror = '{queue: queue_t'(queues[i]), credit: BURST_W'(credit)};
      model.refresh(queues[i], credit);
    end
    @(negedge clk);
    fh_mirror_valid = 1'b0;
  endtask

  // Seal a frame and resolve its placeholders as the map unit does
  task automatic seal(int c, longint frame);
    int guard = 0;

    // Wait for the sweep of the previous seal. The map unit seals once a
    // frame, far apart from the sweep that follows each seal.
    while (u_dut.u_control.pending_q[c] && (guard < 5000)) begin
      @(negedge clk);
      guard++;
    end
    if (guard > 0) begin
      $display("[%0d ch]   seal of frame %0d waited %0d cycles for the previous sweep",
               NUM_CHANNELS, frame, guard);
    end
    @(negedge clk);
    seal_valid[c] = 1'b1;
    seal_frame[c] = frame_t'(frame);
    @(negedge clk);
    seal_valid[c] = 1'b0;
    model.seal_frame(c, frame);
    lookups(c, frame);
  endtask

  task automatic lookups(int c, longint frame);
    lookups_in(c, frame, tables[c]);
  endtask

  // Resolve the placeholders of a frame built with the given table
  task automatic lookups_in(int c, longint frame, periodic_entry_t built[$]);
    foreach (built[i]) begin
      if ((built[i].kind == PERIODIC_FRONTHAUL) && model.occurs(built[i], frame)) begin
        int guard = 0;
        int want = model.lookup(c, i, frame);
        @(negedge clk);
        booking_request[c] = 1'b1;
        booking_ref[c] = '{entry: entry_index_t'(i), frame: frame_t'(frame)};
        @(negedge clk);
        booking_request[c] = 1'b0;
        while (!booking_response[c] && (guard < 5000)) begin
          @(negedge clk);
          guard++;
        end
        check(booking_response[c] && (int'(booking_words[c]) == want), $sformatf(
              "lookup ch %0d entry %0d frame %0d: got %0d want %0d",
              c,
              i,
              frame,
              booking_words[c],
              want
              ));
      end
    end
  endtask

  // One frame of the schedule: tick, snapshot, final sweep, seal
  task automatic next_frame();
    set_rx_frame(frame_now + 1);
    publish_snapshot(frame_now, 0, 1'b1, step_count);
    final_sweep();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!model.seal_known[c] || (model.seal[c] < frame_now + LEAD)) begin
        seal(c, frame_now + LEAD);
      end
    end
    wait_open();
    cycles(450);
  endtask

  function automatic cts_model::request_t make_request(int queue, longint bytes, longint seconds,
                                                       longint nanoseconds);
    cts_model::request_t r;
    r = '{default: 0};
    r.tag = next_tag;
    next_tag = (next_tag % 65535) + 1;
    r.queue = queue;
    r.bytes = bytes;
    r.seconds = seconds;
    r.nanoseconds = nanoseconds;
    return r;
  endfunction

  // Drive one beat and wait for its transfer
  task automatic beat(logic [63:0] data, logic last);
    @(negedge clk);
    coop_valid = 1'b1;
    coop_data  = data;
    coop_last  = last;
    @(posedge clk);
    while (!coop_ready) @(posedge clk);
    @(negedge clk);
    coop_valid = 1'b0;
  endtask

  // Send server
  typedef struct {
    cts_model::request_t request;
    int shape;
    bit check_latency;
    bit race;
    bit back_to_back;
  } send_args_t;

  send_args_t send_args;
  bit send_busy;

  // Hand every request to one process. Verilator copies a module task into each call site, and
  // the tests call send from 55 places in each of the two bench instances.
  task automatic send(cts_model::request_t r, int shape = 0, bit check_latency = 1, bit race = 0,
                      bit back_to_back = 0);
    send_args = '{r, shape, check_latency, race, back_to_back};
    send_busy = 1'b1;
    wait (!send_busy);
  endtask

  initial begin
    send_busy = 1'b0;
    forever begin
      wait (send_busy);
      send_request(send_args.request, send_args.shape, send_args.check_latency, send_args.race,
                   send_args.back_to_back);
      send_busy = 1'b0;
    end
  end

  // Send a request; shape 1 is a lone first beat with tlast, shape 2 a second
  // beat without tlast followed by stray beats up to the next tlast
  task automatic send_request(cts_model::request_t r, int shape, bit check_latency, bit race,
                              bit back_to_back);
    coop_req0_t first;
    coop_req1_t second;
    sent_t sent;

    first = '{
        tag: TAG_W'(r.tag),
        queue: queue_t'(r.queue),
        reserved: 6'(r.reserved0),
        bytes: REQ_BYTES_W'(r.bytes)
    };
    second = '{
        seconds: 32'(r.seconds),
        reserved: 2'(r.reserved1),
        nanoseconds: NS_W'(r.nanoseconds)
    };
    r.framing_bad = shape != 0;
    sent = '{
        request: r,
        last_cycle: 0,
        check_latency: check_latency && !backpressure,
        check_counted: check_latency,
        race: race
    };

    if (!back_to_back) @(negedge clk);
    coop_valid = 1'b1;
    coop_data  = first;
    coop_last  = (shape == 1);
    @(posedge clk);
    while (!coop_ready) @(posedge clk);
    if (shape == 1) begin
      sent.last_cycle = cycle;
      pending.push_back(sent);
    end else begin
      @(negedge clk);
      coop_data = second;
      coop_last = (shape == 0);
      @(posedge clk);
      while (!coop_ready) @(posedge clk);
      sent.last_cycle = cycle;
      pending.push_back(sent);
      if (shape == 2) begin
        @(negedge clk);
        coop_valid = 1'b0;
        beat(64'hDEAD_BEEF_0000_0001, 1'b0);
        beat(64'hDEAD_BEEF_0000_0002, 1'b0);
        beat(64'hDEAD_BEEF_0000_0003, 1'b1);
      end
    end
    @(negedge clk);
    coop_valid = 1'b0;
    coop_last  = 1'b0;
  endtask

  // Host read of the fronthaul table
  task automatic table_read(int index, int word, output logic [31:0] data);
    int guard = 0;
    @(negedge clk);
    table_req = '{
        valid: 1'b1,
        write: 1'b0,
        table_id: TBL_FRONTHAUL,
        channel: 1'b0,
        index: 10'(index),
        word: 2'(word),
        wdata: '0
    };
    @(posedge clk);
    while (!table_rsp.ack && (guard < 100)) begin
      @(posedge clk);
      guard++;
    end
    data = table_rsp.rdata;
    @(negedge clk);
    table_req = '0;
    cycles(1);
  endtask

  // A write is acknowledged and changes nothing, a read past the slots gives zero
  task automatic table_write_and_range();
    logic [31:0] original;
    logic [31:0] after;
    int guard = 0;
    table_read(0, 1, original);
    @(negedge clk);
    table_req = '{
        valid: 1'b1,
        write: 1'b1,
        table_id: TBL_FRONTHAUL,
        channel: 1'b0,
        index: '0,
        word: 2'd1,
        wdata: 32'h1234
    };
    @(posedge clk);
    while (!table_rsp.ack && (guard < 100)) begin
      @(posedge clk);
      guard++;
    end
    check(table_rsp.ack, "table write acknowledged");
    @(negedge clk);
    table_req = '0;
    cycles(1);
    table_read(0, 1, after);
    check(after == original, "table write ignored");
    table_read(100, 0, after);
    check(after == '0, "read past the slots");
  endtask

  // Every slot against the model's queues, mirrors and outstanding words
  task automatic check_table();
    int seen[int];
    logic [31:0] data;
    for (int s = 0; s < FH_QUEUES; s++) begin
      table_read(s, 0, data);
      check(data[30:QUEUE_W] == '0, $sformatf("slot %0d word 0 reads %08h", s, data));
      if (data[31]) begin
        int q = int'(data[QUEUE_W-1:0]);
        logic [31:0] credit;
        logic [31:0] words;
        seen[q] = 1;
        table_read(s, 1, credit);
        table_read(s, 2, words);
        check(model.allocated.exists(q) && model.allocated[q], $sformatf(
              "slot %0d holds queue %0d that has no entry", s, q));
        check(int'(credit) == model.value(model.mirror, q), $sformatf(
              "mirror of queue %0d: got %0d want %0d", q, credit, model.value(model.mirror, q)));
        check(int'(words) == model.value(model.outstanding, q), $sformatf(
              "outstanding of queue %0d: got %0d want %0d",
              q,
              words,
              model.value(
                  model.outstanding, q
              )
              ));
      end
    end
    // A queue that lost its slot to a commit may still owe words without one
    foreach (model.allocated[q]) begin
      if (model.allocated[q] && model.known(q)) begin
        check(seen.exists(q), $sformatf("queue %0d has no slot", q));
      end
    end
  endtask

  task automatic check_misses(string where);
    int queues[int];
    foreach (model.misses[q]) queues[q] = 1;
    foreach (port_misses[q]) queues[q] = 1;
    foreach (event_misses[q]) queues[q] = 1;
    foreach (model.lost[q]) queues[q] = 1;
    foreach (event_lost[q]) queues[q] = 1;
    cycles(20);
    foreach (queues[q]) begin
      check(count_of(model.misses, q) == count_of(port_misses, q), $sformatf(
            "%s: miss beats of queue %0d: got %0d want %0d",
            where,
            q,
            count_of(
                port_misses, q
            ),
            count_of(
                model.misses, q
            )
            ));
      check(count_of(model.misses, q) == count_of(event_misses, q), $sformatf(
            "%s: miss events of queue %0d: got %0d want %0d",
            where,
            q,
            count_of(
                event_misses, q
            ),
            count_of(
                model.misses, q
            )
            ));
      check(count_of(model.lost, q) == count_of(event_lost, q), $sformatf(
            "%s: lost events of queue %0d: got %0d want %0d",
            where,
            q,
            count_of(
                event_lost, q
            ),
            count_of(
                model.lost, q
            )
            ));
    end
    check(unexpected_events == 0, $sformatf("%s: %0d unexpected events", where, unexpected_events));
    foreach (model.miss_frames[k]) begin
      check(event_frames.exists(k) && (event_frames[k] == model.miss_frames[k]), $sformatf(
            "%s: miss events for queue@frame %s", where, k));
    end
    foreach (event_frames[k]) begin
      check(model.miss_frames.exists(k), $sformatf("%s: unexpected miss event %s", where, k));
    end
  endtask

  function automatic periodic_entry_t entry(periodic_kind_e kind, int queue, int onu, int offset,
                                            int length, int period_log2, int phase);
    periodic_entry_t e;
    e = '0;
    e.kind = kind;
    e.queue = queue_t'(queue);
    e.onu = onu_t'(onu);
    e.offset = word_t'(offset);
    e.length = len_t'(length);
    e.period_log2 = PERIOD_LOG2_W'(period_log2);
    e.phase = PHASE_W'(phase);
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "cts_tests.svh"

endmodule
