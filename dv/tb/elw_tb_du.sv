// Distributed unit model

module elw_tb_du
  import elw_pkg::*;
  import elw_tb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    request_tvalid_o,
    input  logic                    request_tready_i,
    output logic        [     63:0] request_tdata_o,
    output logic                    request_tlast_o,
    input  logic                    verdict_tvalid_i,
    output logic                    verdict_tready_o,
    input  logic        [     63:0] verdict_tdata_i,
    input  logic                    verdict_tlast_i,
    input  logic                    clk_word_i,
    input  logic                    rst_word_ni,
    input  frame_t                  word_frame_i,
    input  word_t                   word_count_i,
    input  logic                    pps_i,
    input  logic                    tod_load_valid_i,
    input  logic        [SEC_W-1:0] tod_load_seconds_i,
    input  logic        [ NS_W-1:0] tod_load_nanoseconds_i,
    input  logic                    tod_step_valid_i,
    input  logic signed [     31:0] tod_step_ns_i,
    input  logic                    tod_slew_valid_i,
    input  logic signed [     31:0] tod_slew_ns_i,
    input  logic                    tod_trim_valid_i,
    input  logic signed [     31:0] tod_trim_i
);

  localparam int unsigned TIMEOUT = 10_000;

  // Time of day in 2^-32 ns below the second
  localparam longint INCREMENT = 64'h0000_0002_926F_ABB8;
  localparam longint SECOND = 64'd1_000_000_000 << 32;
  localparam longint SLEW_STEP = 64'h0000_0000_0040_0000;

  // A snapshot after a load, step or slew is taken as landed in the core this many core cycles
  // after it is latched. Tests send no request between the latch and this point.
  localparam int unsigned SNAPSHOT_SETTLE = 400;

  // Requests are sent only this many words before the next frame start at the latest
  localparam int unsigned SAFE_LAST_WORD = 40_000;

  typedef struct {
    bit [63:0] beat;
    bit last;
  } beat_t;

  typedef struct {
    longint deadline_word;
    int unsigned words;
    longint unsigned done_cycle;
  } pending_t;

  int unsigned ready_percent = 100;

  // While set, a request the model judges as rejected may come back as BLOCKING_CHANGED
  bit blocking_change_tolerated;
  longint unsigned blocking_changed_arrivals[$];
  longint unsigned request_stall_cycles[$];
  bit [63:0] expected[$];
  pending_t pending[$];
  verdict_rec_t verdicts[$];
  longint unsigned verdict_latencies[$];
  beat_t beats[$];
  bit [63:0] received[$];
  longint unsigned request_done_cycle;
  longint unsigned verdict_valid_cycle;
  longint unsigned stall_cycles[$];
  bit verdict_waiting;
  bit beat_taken;
  bit hold_last;
  bit discarding;
  longint unsigned requests_sent;

  // Time base reference
  longint tod_seconds;
  longint tod_fraction;
  bit tod_valid;
  int unsigned step_count;
  int trim_value;
  longint slew_left;
  bit load_pending;
  longint load_seconds;
  longint load_nanoseconds;
  bit [3:0] pps_history;
  bit [3:0] pps_sampled;
  longint unsigned word_absolute;

  // Sampled servo inputs
  bit sampled_load;
  longint sampled_load_seconds;
  longint sampled_load_nanoseconds;
  bit sampled_step;
  int sampled_step_ns;
  bit sampled_slew;
  int sampled_slew_ns;
  bit sampled_trim;
  int sampled_trim_value;

  // Snapshot crossing to the core
  bit crossing;
  longint unsigned crossing_since;
  bit snapshot_valid_q;
  int unsigned snapshot_step_q;
  int unsigned snapshot_frame_q;
  int unsigned snapshot_word_q;
  longint snapshot_seconds_q;
  int unsigned snapshot_nanoseconds_q;
  int snapshot_trim_q;
  event time_changed;

  initial begin
    request_tvalid_o = 0;
    request_tdata_o  = '0;
    request_tlast_o  = 0;
    verdict_tready_o = 0;
    verdict_waiting  = 0;
    hold_last        = 0;
    crossing         = 0;
    requests_sent    = 0;
    blocking_change_tolerated = 0;
  end

  // ---------------------------------------------------------------------------
  // Time of day
  // ---------------------------------------------------------------------------

  // Inputs are sampled at the rising edge, as the time base samples them
  always @(posedge clk_word_i) begin
    pps_sampled <= {pps_sampled[2:0], pps_i === 1'b1};
    sampled_load <= tod_load_valid_i === 1'b1;
    sampled_load_seconds <= longint'(tod_load_seconds_i);
    sampled_load_nanoseconds <= longint'(tod_load_nanoseconds_i);
    sampled_step <= tod_step_valid_i === 1'b1;
    sampled_step_ns <= tod_step_ns_i;
    sampled_slew <= tod_slew_valid_i === 1'b1;
    sampled_slew_ns <= tod_slew_ns_i;
    sampled_trim <= tod_trim_valid_i === 1'b1;
    sampled_trim_value <= tod_trim_i;
  end

  // Advance T(n) in the middle of word cycle n from the inputs of cycle n - 1
  always @(negedge clk_word_i) begin
    longint increment;
    longint slew_part;
    bit changed;
    if (!rst_word_ni) begin
      tod_seconds = 0;
      tod_fraction = 0;
      tod_valid = 0;
      step_count = 0;
      trim_value = 0;
      slew_left = 0;
      load_pending = 0;
      pps_history = '0;
      word_absolute = 0;
    end else begin
      word_absolute = longint'(word_frame_i) * FRAME_WORDS + longint'(word_count_i);
      changed = 0;

      // Take the slew part of this cycle
      slew_part = slew_left;
      if (slew_part > SLEW_STEP) slew_part = SLEW_STEP;
      if (slew_part < -SLEW_STEP) slew_part = -SLEW_STEP;
      slew_left -= slew_part;

      // Add the increment and the step
      increment = INCREMENT + longint'(trim_value) + slew_part;
      if (sampled_step) begin
        increment += longint'(sampled_step_ns) <<< 32;
        step_count++;
        changed = 1;
      end
      tod_fraction += increment;
      while (tod_fraction >= SECOND) begin
        tod_fraction -= SECOND;
        tod_seconds++;
      end
      while (tod_fraction < 0) begin
        tod_fraction += SECOND;
        tod_seconds--;
      end

      // Load at the synchronized PPS edge, seen in the cycle before this one
      pps_history = pps_sampled;
      if (pps_history[2] && !pps_history[3] && load_pending) begin
        tod_seconds = load_seconds;
        tod_fraction = load_nanoseconds <<< 32;
        tod_valid = 1;
        load_pending = 0;
        changed = 1;
      end

      // Take new requests for later cycles
      if (sampled_load) begin
        load_pending = 1;
        load_seconds = sampled_load_seconds;
        load_nanoseconds = sampled_load_nanoseconds;
      end
      if (sampled_slew) begin
        slew_left = longint'(sampled_slew_ns) <<< 32;
        changed   = 1;
      end
      if (sampled_trim) trim_value = sampled_trim_value;

      // Latch snapshots at word 0 and after every applied load, step or slew
      if (changed || word_count_i == 0) latch_snapshot(changed);
    end
  end

  function automatic void latch_snapshot(bit changed);
    snapshot_valid_q = tod_valid;
    snapshot_step_q = step_count;
    snapshot_frame_q = word_frame_i;
    snapshot_word_q = word_count_i;
    snapshot_seconds_q = tod_seconds;
    snapshot_nanoseconds_q = int'(tod_fraction >>> 32);
    snapshot_trim_q = trim_value;
    if (changed) begin
      crossing = 1;
      crossing_since = core_cycle;
      model.step_crossing(1);
      ->time_changed;
    end else if (!crossing) begin
      land_snapshot();
    end
  endfunction

  function automatic void land_snapshot();
    model.time_snapshot(snapshot_valid_q, snapshot_step_q, snapshot_frame_q, snapshot_word_q,
                        snapshot_seconds_q, snapshot_nanoseconds_q, snapshot_trim_q);
  endfunction

  always @(negedge clk_i) begin
    if (crossing && core_cycle >= crossing_since + SNAPSHOT_SETTLE) begin
      crossing = 0;
      model.step_crossing(0);
      land_snapshot();
    end
  end

  // Give the deadline that lies a number of ns after the time of day now
  function automatic void deadline_after(longint nanoseconds, output bit [31:0] seconds,
                                         output bit [NS_W-1:0] fraction_ns);
    longint total;
    longint whole;
    total = (tod_fraction >>> 32) + nanoseconds;
    whole = tod_seconds;
    while (total >= 1_000_000_000) begin
      total -= 1_000_000_000;
      whole++;
    end
    while (total < 0) begin
      total += 1_000_000_000;
      whole--;
    end
    seconds = whole[31:0];
    fraction_ns = NS_W'(total);
  endfunction

  // Find the last word whose time of day is at or before the deadline, on the timeline as it
  // runs now
  function automatic longint deadline_word_now(bit [31:0] seconds, bit [NS_W-1:0] nanoseconds);
    logic signed [127:0] gap;
    logic signed [127:0] increment;
    logic signed [ 31:0] seconds_gap;
    if (!tod_valid) return -1;
    seconds_gap = $signed(seconds - tod_seconds[31:0]);
    gap = (128'(seconds_gap) * 128'(SECOND)) + (128'(nanoseconds) <<< 32) - 128'(tod_fraction);
    increment = 128'(INCREMENT + longint'(trim_value));
    if (gap < 0) return longint'(word_absolute) - 1;
    return longint'(word_absolute) + longint'(gap / increment);
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Queue one request of two beats, sent back to back with the ones before it
  function automatic void post(bit [TAG_W-1:0] tag, queue_t queue, bit [31:0] bytes,
                               bit [31:0] seconds, bit [NS_W-1:0] nanoseconds, bit swap_last = 0);
    coop_req0_t first;
    coop_req1_t second;
    beat_t beat;
    first.tag = tag;
    first.queue = queue;
    first.reserved = '0;
    first.bytes = bytes;
    second.seconds = seconds;
    second.reserved = '0;
    second.nanoseconds = nanoseconds;
    beat.beat = 64'(first);
    beat.last = swap_last;
    beats.push_back(beat);
    beat.beat = 64'(second);
    beat.last = !swap_last;
    beats.push_back(beat);
  endfunction

  // Send a request and wait until its last beat is taken
  task automatic request(bit [TAG_W-1:0] tag, queue_t queue, bit [31:0] bytes, bit [31:0] seconds,
                         bit [NS_W-1:0] nanoseconds, bit swap_last = 0);
    post(tag, queue, bytes, seconds, nanoseconds, swap_last);
    wait_sent();
    progress();
  endtask

  task automatic wait_sent();
    int unsigned cycles;
    cycles = 0;
    while ((beats.size() > 0 || (request_tvalid_o && !beat_taken)) && cycles < TIMEOUT && !hold_last) begin
      @(negedge clk_i);
      cycles++;
    end
    check(beats.size() == 0 && (!request_tvalid_o || beat_taken),
          "cooperative request beats taken");
  endtask

  // Present the queued beats back to back
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      request_tvalid_o = 0;
      beat_taken = 0;
      discarding = 0;
      received = {};
    end else if (!request_tvalid_o || beat_taken) begin
      beat_taken = 0;
      request_tvalid_o = 0;
      if (beats.size() > 0 && !(hold_last && beats[0].last)) begin
        beat_t beat;
        beat = beats.pop_front();
        request_tvalid_o = 1;
        request_tdata_o = beat.beat;
        request_tlast_o = beat.last;
      end
    end
  end

  // Take each accepted beat, and predict the verdict when a request ends. A request ends with a
  // beat carrying tlast or with its second beat. A second beat without tlast makes the request
  // malformed, and the beats after it up to the next tlast are dropped without a verdict.
  always @(posedge clk_i) begin
    if (rst_ni && request_tvalid_o && request_tready_i !== 1'b1 && blocking_change_tolerated) begin
      request_stall_cycles.push_back(core_cycle);
    end
    if (rst_ni && request_tvalid_o && request_tready_i === 1'b1) begin
      beat_taken = 1;
      if (discarding) begin
        discarding = !request_tlast_o;
      end else begin
        received.push_back(request_tdata_o);
        if (request_tlast_o || received.size() == 2) begin
          end_request(request_tlast_o);
          discarding = !request_tlast_o;
        end
      end
    end
  end

  function automatic void end_request(bit last);
    pending_t   entry;
    coop_req0_t head;
    coop_req1_t tail;
    request_done_cycle = core_cycle;
    entry.done_cycle = core_cycle;
    entry.deadline_word = -1;
    head = received[0];
    entry.words = int'((longint'(head.bytes) + 7) >> 3);
    if (received.size() == 2) begin
      tail = received[1];
      entry.deadline_word = deadline_word_now(tail.seconds, tail.nanoseconds);
      expected.push_back(model.du_request(received[0], 0, received[1], last));
    end else begin
      expected.push_back(model.du_request(received[0], 1, '0, 0));
    end
    pending.push_back(entry);
    received = {};
    requests_sent++;
    progress();
  endfunction

  // Wait until a request can meet no build, seal or tick in flight
  task automatic wait_safe();
    bit safe;
    int unsigned cycles;
    cycles = 0;
    do begin
      longint unsigned frame;
      @(negedge clk_i);
      cycles++;
      frame = model.last_built_frame();
      safe = !crossing && word_count_i < SAFE_LAST_WORD && word_count_i > 100 &&
          ticks_done > 0 && model.tick_frame_q == current_frame;
      for (int c = 0; c < num_channels; c++) begin
        if (!(env.sinks[c].frames.exists(frame) && env.sinks[c].frames[frame].valid_seen)) safe = 0;
      end
    end while (!safe && cycles < 4 * 71_875);
    check(safe, "a window for cooperative requests opened within four frames");
  endtask

  // Wait until the time base is valid and its snapshot has landed
  task automatic wait_time_valid();
    int unsigned cycles;
    cycles = 0;
    while ((!tod_valid || crossing) && cycles < 4 * 71_875) begin
      @(negedge clk_i);
      cycles++;
    end
    check(tod_valid && !crossing, "time of day became valid");
  endtask

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------

  // Wait for the next verdict and return it with its latency after the last request beat
  task automatic wait_verdict(output verdict_rec_t verdict, output longint unsigned latency);
    int unsigned cycles;
    cycles = 0;
    while (verdicts.size() == 0 && cycles < TIMEOUT) begin
      @(negedge clk_i);
      cycles++;
    end
    check(verdicts.size() > 0, "verdict received");
    if (verdicts.size() == 0) begin
      verdict = '0;
      latency = '1;
      return;
    end
    verdict = verdicts.pop_front();
    latency = verdict_latencies.pop_front();
  endtask

  // Wait until every request sent has its verdict
  task automatic wait_all_verdicts();
    int unsigned cycles;
    cycles = 0;
    while ((beats.size() > 0 || expected.size() > 0) && cycles < TIMEOUT) begin
      @(negedge clk_i);
      cycles++;
    end
    check(expected.size() == 0, $sformatf("%0d verdicts outstanding", expected.size()));
    verdicts = {};
    verdict_latencies = {};
  endtask

  always @(negedge clk_i) begin
    if (!rst_ni) verdict_tready_o = 0;
    else verdict_tready_o = $urandom_range(99, 0) < ready_percent;
  end

  // Note every cycle in which a verdict waits on tready, since the latency bound leaves them out
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      verdict_waiting = 0;
      stall_cycles = {};
    end else begin
      if (verdict_tvalid_i && !verdict_waiting) begin
        verdict_waiting = 1;
        verdict_valid_cycle = core_cycle;
      end
      if (verdict_tvalid_i && verdict_tready_o) take_verdict();
      else if (verdict_tvalid_i) stall_cycles.push_back(core_cycle);
    end
  end

  // Count the stalled cycles after a request's arrival and before its verdict cycle, and forget
  // the ones no later request can need
  function automatic longint unsigned stalled_between(longint unsigned arrival,
                                                      longint unsigned verdict_cycle);
    longint unsigned held;
    held = 0;
    foreach (stall_cycles[i]) begin
      if (stall_cycles[i] > arrival && stall_cycles[i] < verdict_cycle) held++;
    end
    while (stall_cycles.size() > 0 && pending.size() > 0 &&
           stall_cycles[0] <= pending[0].done_cycle) begin
      void'(stall_cycles.pop_front());
    end
    return held;
  endfunction

  // True for a BLOCKING_CHANGED rejection in place of a rejection the model gave, which leaves
  // no booking to take back
  function automatic bit blocking_changed(verdict_rec_t verdict, verdict_rec_t predicted);
    verdict_rec_t rejected;
    if (!blocking_change_tolerated || predicted.admit) return 0;
    rejected = predicted;
    rejected.reason = verdict_reason_e'(VERDICT_BLOCKING_CHANGED);
    return verdict == rejected;
  endfunction

  function automatic void take_verdict();
    verdict_rec_t verdict;
    pending_t entry;
    longint unsigned latency;
    verdict = verdict_rec_t'(verdict_tdata_i);
    check(verdict_tlast_i === 1'b1, "verdict carries tlast");
    if (expected.size() == 0 || pending.size() == 0) begin
      check(0, $sformatf("verdict %016h without a request", verdict_tdata_i));
    end else begin
      entry = pending.pop_front();
      if (blocking_changed(verdict, expected[0])) begin
        blocking_changed_arrivals.push_back(entry.done_cycle);
      end else begin
        check(verdict_tdata_i == expected[0], $sformatf(
              "verdict %016h, model %016h", verdict_tdata_i, expected[0]));
      end
      void'(expected.pop_front());
      latency = verdict_valid_cycle - entry.done_cycle;
      env.coop.verdict(verdict, entry.words, entry.deadline_word, latency,
                       stalled_between(entry.done_cycle, verdict_valid_cycle));
      verdicts.push_back(verdict);
      verdict_latencies.push_back(latency);
    end
    verdict_waiting = 0;
    progress();
  endfunction

endmodule
