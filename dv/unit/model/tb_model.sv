// Reference model self-test

module tb_model;
  import elw_pkg::*;
  import elw_model_pkg::*;

  localparam bit [15:0] CONTROL = 16'h0008;
  localparam bit [15:0] MAP_LEAD = 16'h0010;
  localparam bit [15:0] ROUND_LIMIT = 16'h0020;
  localparam bit [15:0] AGE_LIMIT = 16'h0024;
  localparam bit [15:0] FILTER_COUNT = 16'h0028;
  localparam bit [15:0] FRONTHAUL_MARGIN = 16'h002C;
  localparam bit [15:0] REPORT_POLL = 16'h0030;
  localparam bit [15:0] DISCOVERY = 16'h0034;
  localparam bit [15:0] DISCOVERY_WINDOW = 16'h0038;
  localparam bit [15:0] RANGING = 16'h003C;
  localparam bit [15:0] DISCOVERY_LENGTH = 16'h0064;
  localparam bit [15:0] RANGING_WINDOW = 16'h0068;
  localparam bit [15:0] EQD_TABLE = 16'h3800;

  int passed;
  int failed;

  // Result checks

  function automatic void check(string name, longint got, longint expected);
    if (got == expected) begin
      passed++;
      $display("  pass  %s = %0d", name, got);
    end else begin
      failed++;
      $display("  FAIL  %s = %0d, expected %0d", name, got, expected);
    end
  endfunction

  function automatic void check_records(string name, bit [63:0] got[$], bit [63:0] expected[$]);
    bit same;
    same = got.size() == expected.size();
    foreach (expected[i]) if (same && got[i] != expected[i]) same = 0;
    if (same) begin
      passed++;
      $display("  pass  %s, %0d records", name, got.size());
      return;
    end
    failed++;
    $display("  FAIL  %s, %0d records, expected %0d", name, got.size(), expected.size());
    foreach (got[i]) $display("        got      %016h", got[i]);
    foreach (expected[i]) $display("        expected %016h", expected[i]);
  endfunction

  // Record builders

  function automatic bit [63:0] header(map_kind_e kind, int count, int unsigned frame);
    map_header_t record;
    record = '0;
    record.rec_type = MAP_HEADER;
    record.kind = kind;
    record.count = 11'(count);
    record.frame = frame;
    return record;
  endfunction

  function automatic bit [63:0] grant(int queue, int onu, int start, int length, int profile,
                                      bit [4:0] flags);
    map_grant_t record;
    record = '0;
    record.rec_type = MAP_GRANT;
    record.queue = queue_t'(queue);
    record.onu = onu_t'(onu);
    record.start_word = word_t'(start);
    record.length = len_t'(length);
    record.profile = profile_t'(profile);
    record.flags = flags;
    return record;
  endfunction

  function automatic bit [63:0] eqd_record(int onu, int value, int unsigned frame);
    map_eqd_t record;
    record = '0;
    record.rec_type = MAP_EQD;
    record.onu = onu_t'(onu);
    record.eqd = eqd_t'(value);
    record.effective_frame = frame;
    return record;
  endfunction

  // Flags in record order: fixed, fronthaul, ranging, discovery, first
  localparam bit [4:0] FIRST = 5'b00001;
  localparam bit [4:0] FIXED_FIRST = 5'b10001;
  localparam bit [4:0] WINDOW_FIRST = 5'b00111;
  localparam bit [4:0] FRONTHAUL_FIRST = 5'b01001;
  localparam bit [4:0] NONE = 5'b00000;

  // Cooperative records

  function automatic bit [63:0] request_head(int tag, int queue, longint bytes);
    coop_req0_t record;
    record = '0;
    record.tag = 16'(tag);
    record.queue = queue_t'(queue);
    record.bytes = 32'(bytes);
    return record;
  endfunction

  function automatic bit [63:0] request_tail(longint seconds, longint nanoseconds);
    coop_req1_t record;
    record = '0;
    record.seconds = 32'(seconds);
    record.nanoseconds = 30'(nanoseconds);
    return record;
  endfunction

  function automatic bit [63:0] verdict(int tag, int queue, verdict_reason_e reason,
                                        int channel = 0, int frame = 0, int start = 0);
    verdict_rec_t record;
    record = '0;
    record.tag = 16'(tag);
    record.queue = queue_t'(queue);
    record.admit = reason == REASON_ADMITTED;
    record.reason = reason;
    record.channel = 1'(channel);
    record.frame = rframe_t'(frame);
    record.start_word = word_t'(start);
    return record;
  endfunction

  function automatic void check_verdict(string name, bit [63:0] got, bit [63:0] expected);
    verdict_rec_t seen;
    verdict_rec_t wanted;
    seen   = got;
    wanted = expected;
    if (got == expected) begin
      passed++;
      $display("  pass  %s, reason %0d frame %0d start %0d", name, seen.reason, seen.frame,
               seen.start_word);
      return;
    end
    failed++;
    $display("  FAIL  %s, reason %0d admit %0d ch %0d frame %0d start %0d", name, seen.reason,
             seen.admit, seen.channel, seen.frame, seen.start_word);
    $display("        expected reason %0d admit %0d ch %0d frame %0d start %0d", wanted.reason,
             wanted.admit, wanted.channel, wanted.frame, wanted.start_word);
  endfunction

  // Send one well-formed request with a deadline in ns after second 1000
  function automatic bit [63:0] request(elw_model model, int tag, int queue, longint bytes,
                                        longint delta);
    longint seconds;
    longint nanoseconds;
    seconds = 1000 + delta / 1_000_000_000;
    nanoseconds = delta % 1_000_000_000;
    if (nanoseconds < 0) begin
      seconds -= 1;
      nanoseconds += 1_000_000_000;
    end
    return model.du_request(
        request_head(tag, queue, bytes), 0, request_tail(seconds, nanoseconds), 1
    );
  endfunction

  // Host writes

  function automatic void write_profile(elw_model model, int index, int guard, int preamble,
                                        int delimiter, int rx_reset, int agc_reset, int cdr_lock);
    profile_entry_t entry;
    entry = '0;
    entry.guard = 8'(guard);
    entry.preamble = 8'(preamble);
    entry.delimiter = 4'(delimiter);
    entry.rx_reset_offset = 8'(rx_reset);
    entry.agc_reset_offset = 8'(agc_reset);
    entry.cdr_lock_offset = 8'(cdr_lock);
    model.host_write(16'h1000 + 16'(8 * index), entry[31:0]);
    model.host_write(16'h1004 + 16'(8 * index), entry[63:32]);
  endfunction

  function automatic void write_onu(elw_model model, int onu, int channels, int profile);
    onu_entry_t entry;
    entry.active   = 1;
    entry.channels = 2'(channels);
    entry.profile  = profile_t'(profile);
    model.host_write(16'h2000 + 16'(4 * onu), {27'b0, entry});
  endfunction

  function automatic void write_periodic(elw_model model, int channel, int index,
                                         periodic_kind_e kind, int queue, int period_log2,
                                         int phase, int onu, int offset, int length);
    periodic_entry_t entry;
    bit [15:0] address;
    entry = '0;
    entry.kind = kind;
    entry.queue = queue_t'(queue);
    entry.period_log2 = 3'(period_log2);
    entry.phase = 7'(phase);
    entry.onu = onu_t'(onu);
    entry.offset = word_t'(offset);
    entry.length = len_t'(length);
    address = 16'h3000 + 16'(channel * 16'h400) + 16'(8 * index);
    model.host_write(address, entry[31:0]);
    model.host_write(address + 4, entry[63:32]);
  endfunction

  function automatic void write_service(elw_model model, int queue, int onu, tier_e tier,
                                        channel_policy_e policy, int weight, int fixed_rate,
                                        int burst_size, int assured_rate, int max_rate);
    service_entry_t entry;
    bit [15:0] address;
    entry = '0;
    entry.valid = 1;
    entry.onu = onu_t'(onu);
    entry.tier = tier;
    entry.policy = policy;
    entry.weight = 8'(weight);
    entry.fixed_rate = 16'(fixed_rate);
    entry.burst_size = 16'(burst_size);
    entry.assured_rate = 24'(assured_rate);
    entry.max_rate = 24'(max_rate);
    address = 16'h8000 + 16'(16 * queue);
    for (int k = 0; k < 4; k++) model.host_write(address + 16'(4 * k), entry[32*k+:32]);
  endfunction

  function automatic bit [63:0] report(int queue, int frame, int bytes);
    report_rec_t record;
    record = '0;
    record.kind = UP_REPORT;
    record.queue = queue_t'(queue);
    record.frame = rframe_t'(frame);
    record.backlog_bytes = 32'(bytes);
    return record;
  endfunction

  // Give profile 0 a pre of 21 and an overhead of 22 at the reset drift margin of 1
  function automatic elw_model setup(int channels);
    elw_model model;
    model = new(channels);
    write_profile(model, 0, 8, 10, 2, 16, 12, 4);
    model.host_write(MAP_LEAD, 2);
    return model;
  endfunction

  // Set up one channel with discovery windows at a given offset and length
  function automatic elw_model discovery_setup(bit [31:0] discovery, int offset, int length);
    elw_model model;
    model = setup(1);
    model.host_write(DISCOVERY, discovery);
    model.host_write(DISCOVERY_WINDOW, 32'(offset));
    model.host_write(DISCOVERY_LENGTH, 32'(length));
    return model;
  endfunction

  // ONU 1 holds fixed queue 10 at word 30000 for 1000 words in every frame
  function automatic void write_fixed_onu(elw_model model);
    write_onu(model, 1, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 1000);
  endfunction

  function automatic void tick_range(elw_model model, int unsigned first, int unsigned last);
    for (int unsigned r = first; r <= last; r++) model.frame_tick(r);
  endfunction

  // Commit the tables, enable, and build frame 102 at receiver frame 100
  function automatic void start(elw_model model);
    model.commit_accepted();
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
  endfunction

  // -------------------------------------------------------------------------
  // Cases
  // -------------------------------------------------------------------------

  // Budget of frame 118 with a 101-word tail, a window at 20000 in every frame and a head item
  // of 119 at 79
  task automatic case_budget();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case budget: tail, window and head item of the next frame");
    model = discovery_setup(32'h0000_0101, 20000, 500);
    write_onu(model, 1, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 11, 1, 1, 1, 100, 50);
    write_periodic(model, 0, 1, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 1000);
    write_periodic(model, 0, 2, PERIODIC_FIXED, 12, 1, 1, 1, 48500, 200);
    start(model);
    tick_range(model, 101, 116);
    check("built frame", model.last_built_frame(), 118);

    // The window of frame 119 ends the build at word 0 of 119, before the head item at 79.
    // Gaps [101,20000), [20500,29979) and [31001,48600) hold 46977 words.
    check("limit", model.build_limit[0], 48600);
    check("gaps", model.budget_gaps[0].size(), 3);
    check("first gap start", model.budget_gaps[0][0].start, 101);
    check("capacity", model.budget_capacity[0], 46977 - 3 * 22);
    check("slots", model.budget_slots[0], 512 - 2 - 2);

    model.get_map(0, 118, records);
    expected = '{
        header(MAP_NORMAL, 2, 118),
        grant(0, 0, 20000, 500, 0, WINDOW_FIRST),
        grant(10, 1, 30000, 1000, 0, FIXED_FIRST)
    };
    check_records("map of 118", records, expected);
    model.get_fallback(0, 118, records);
    expected = '{header(MAP_FALLBACK, 1, 118), grant(10, 1, 30000, 1000, 0, FIXED_FIRST)};
    check_records("fallback of 118 drops the window", records, expected);
  endtask

  // Capacity 613 runs out on queue 6 in frame 102 and on queue 7 in frame 103
  task automatic case_assured();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case assured: capacity runs out and the start pointer moves");
    model = setup(1);
    write_onu(model, 2, 1, 0);
    for (int o = 3; o <= 5; o++) write_onu(model, o, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 900, 0, 0, 2, 100, 48000);
    for (int q = 5; q <= 7; q++) begin
      write_service(model, q, q - 2, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 4000, 300 << 8, 300 << 8);
    end
    model.commit_accepted();
    model.frame_tick(99);
    for (int q = 5; q <= 7; q++) model.upstream_record(0, report(q, 99, 8000));
    model.host_write(CONTROL, 1);

    // Gaps [0,79) and [48101,48679) give 657 words less two overheads
    model.frame_tick(100);
    check("capacity of 102", model.budget_capacity[0], 613);
    check("queue 5 granted", model.granted_dynamic(5), 300);
    check("queue 6 granted", model.granted_dynamic(6), 269);
    check("queue 7 granted", model.granted_dynamic(7), 0);
    check("pointer after 102", model.assured_start, 6);
    check("queue 6 allowance", model.allowance[6], 31 << 8);

    // Split queue 5 across both gaps
    model.get_map(0, 102, records);
    expected = '{
        header(MAP_NORMAL, 4, 102),
        grant(5, 3, 21, 57, 0, FIRST),
        grant(900, 2, 100, 48000, 0, FIXED_FIRST),
        grant(5, 3, 48122, 243, 0, FIRST),
        grant(6, 4, 48387, 269, 0, FIRST)
    };
    check_records("map of 102 with a split", records, expected);

    // The 57-word tail leaves gaps [57,79) and [48101,48679), so capacity is 556
    model.frame_tick(101);
    check("capacity of 103", model.budget_capacity[0], 556);
    check("queue 6 granted", model.granted_dynamic(6), 331);
    check("queue 7 granted", model.granted_dynamic(7), 181);
    check("queue 5 granted", model.granted_dynamic(5), 0);
    check("pointer after 103", model.assured_start, 7);
    check("queue 7 credit", model.credit_words(7), 600);
    model.get_map(0, 103, records);
    expected = '{
        header(MAP_NORMAL, 3, 103),
        grant(900, 2, 100, 48000, 0, FIXED_FIRST),
        grant(6, 4, 48122, 331, 0, FIRST),
        grant(7, 5, 48475, 181, 0, FIRST)
    };
    check_records("map of 103 skips the short gap", records, expected);
  endtask

  // Weights 1 and 3 at quantum 64 over two rounds give 64+64 and 192+8 words
  task automatic case_rounds();
    elw_model model;

    $display("case rounds: two weights over two rounds");
    model = setup(1);
    write_onu(model, 6, 1, 0);
    write_onu(model, 7, 1, 0);
    write_service(model, 20, 6, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 4000, 0, 1000 << 8);
    write_service(model, 21, 7, TIER_BEST_EFFORT, POLICY_CH0, 3, 0, 4000, 0, 1000 << 8);
    model.host_write(ROUND_LIMIT, 2);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(20, 99, 1600));
    model.upstream_record(0, report(21, 99, 1600));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
    check("capacity", model.budget_capacity[0], 48600 + 8192 - 22);
    check("queue 20 granted", model.granted_dynamic(20), 128);
    check("queue 21 granted", model.granted_dynamic(21), 200);
    check("queue 20 deficit", model.queue_deficit(20), 0);
    check("queue 21 deficit", model.queue_deficit(21), 184);
    check("best-effort start", model.round_start[1], 22);

    // Queue 21 has nothing left, so its deficit clears, and queue 20 takes 64 then 8
    model.frame_tick(101);
    check("queue 20 granted", model.granted_dynamic(20), 72);
    check("queue 21 granted", model.granted_dynamic(21), 0);
    check("queue 20 deficit", model.queue_deficit(20), 56);
    check("queue 21 deficit", model.queue_deficit(21), 0);
    check("best-effort start", model.round_start[1], 21);
  endtask

  // Queue 30 wants 1000 words, channel 0 has 591 after overhead, 409 spill to channel 1
  task automatic case_bonded();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case bonded: home channel fills, the rest spills");
    model = setup(2);
    write_onu(model, 8, 3, 0);
    write_onu(model, 9, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 901, 0, 0, 9, 100, 48000);
    write_service(model, 30, 8, TIER_NON_ASSURED, POLICY_BOTH_CH0, 1, 0, 4000, 1000 << 8,
                  1000 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(1, report(30, 99, 64000));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
    check("channel 0 capacity", model.budget_capacity[0], 613);
    check("channel 1 capacity", model.budget_capacity[1], 48600 + 8192 - 22);
    check("queue 30 granted", model.granted_dynamic(30), 1000);
    check("channel 0 words", model.dynamic_words[0][30], 591);
    check("channel 1 words", model.dynamic_words[1][30], 409);
    model.get_map(0, 102, records);
    expected = '{
        header(MAP_NORMAL, 3, 102),
        grant(30, 8, 21, 57, 0, FIRST),
        grant(901, 9, 100, 48000, 0, FIXED_FIRST),
        grant(30, 8, 48122, 534, 0, FIRST)
    };
    check_records("channel 0 map", records, expected);
    model.get_map(1, 102, records);
    expected = '{header(MAP_NORMAL, 1, 102), grant(30, 8, 21, 409, 0, FIRST)};
    check_records("channel 1 map", records, expected);
  endtask

  // ONU 10 has 250 dynamic words and 378 free words after its fixed grant, so they append
  task automatic case_append();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case append: dynamic words follow the fixed grant");
    model = setup(1);
    write_onu(model, 10, 1, 0);
    write_onu(model, 11, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 40, 0, 0, 10, 1000, 100);
    write_periodic(model, 0, 1, PERIODIC_FIXED, 902, 0, 0, 11, 1500, 100);
    write_service(model, 40, 10, TIER_NON_ASSURED, POLICY_CH0, 1, 100, 4000, 200 << 8, 300 << 8);
    write_service(model, 41, 10, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 1000, 50 << 8, 50 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(40, 99, 2400));
    model.upstream_record(0, report(41, 99, 400));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
    check("queue 40 granted", model.granted_dynamic(40), 200);
    check("queue 41 granted", model.granted_dynamic(41), 50);
    model.get_map(0, 102, records);
    expected = '{
        header(MAP_NORMAL, 4, 102),
        grant(40, 10, 1000, 100, 0, FIXED_FIRST),
        grant(40, 10, 1100, 200, 0, NONE),
        grant(41, 10, 1300, 50, 0, NONE),
        grant(902, 11, 1500, 100, 0, FIXED_FIRST)
    };
    check_records("map of 102", records, expected);
  endtask

  // A fallback drops 100 dynamic words that return to credit, allowance and flight in frame 103
  task automatic case_refund();
    elw_model model;
    bucket_t  state;

    $display("case refund: a fallback refund is netted in the next sweep");
    model = setup(1);
    write_onu(model, 12, 1, 0);
    write_service(model, 50, 12, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 1000, 100 << 8, 100 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(50, 99, 8000));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
    check("queue 50 granted", model.granted_dynamic(50), 100);
    check("in flight", model.words_in_flight(50), 100);
    model.map_outcome(0, 102, 1);
    check("refund pending", model.pending_refund(50), 100);
    check("granted bytes", model.granted_bytes[50], 0);

    model.frame_tick(101);
    model.bucket(50, state);
    check("demand of 103", model.queue_demand(50), 900);
    check("queue 50 granted", model.granted_dynamic(50), 100);
    check("credit", state.credit, 100 << 8);
    check("allowance", state.allowance, 100 << 8);
    check("in flight", model.words_in_flight(50), 100);
    check("refund pending", model.pending_refund(50), 0);
  endtask

  // Fixed rate 100 against burst 300 leaves fixed credit 200, 300, 200 over frames 102 to 104
  task automatic case_fixed_credit();
    elw_model model;
    bucket_t state;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case fixed credit: fixed words come from their own bucket");
    model = setup(1);
    write_onu(model, 13, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 60, 1, 0, 13, 2000, 100);
    write_service(model, 60, 13, TIER_BEST_EFFORT, POLICY_CH0, 1, 100, 300, 0, 150 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.bucket(60, state);
    check("fixed credit after commit", state.fixed_credit, 300 << 8);
    model.upstream_record(0, report(60, 99, 1040));
    model.host_write(CONTROL, 1);

    // Demand 130 less 100 fixed words leaves 30 dynamic words
    model.frame_tick(100);
    model.bucket(60, state);
    check("credit of 102", model.credit_words(60), 50);
    check("granted of 102", model.granted_dynamic(60), 30);
    check("fixed credit", state.fixed_credit, 200 << 8);
    check("credit", state.credit, 20 << 8);
    check("in flight", model.words_in_flight(60), 130);
    model.get_map(0, 102, records);
    expected = '{
        header(MAP_NORMAL, 2, 102),
        grant(60, 13, 2000, 100, 0, FIXED_FIRST),
        grant(60, 13, 2100, 30, 0, NONE)
    };
    check_records("map of 102", records, expected);

    model.frame_tick(101);
    model.bucket(60, state);
    check("credit of 103", model.credit_words(60), 70);
    check("fixed credit", state.fixed_credit, 300 << 8);

    model.frame_tick(102);
    model.bucket(60, state);
    check("credit of 104", model.credit_words(60), 120);
    check("fixed credit", state.fixed_credit, 200 << 8);
    check("in flight", model.words_in_flight(60), 230);
  endtask

  // Frame 0x0001 is newer than 0xFFFE across the wrap, so 0xFFFF after it is stale
  task automatic case_stale();
    elw_model model;
    bit [63:0] record;

    $display("case stale: serial comparison across the 16-bit wrap");
    model = setup(1);
    write_onu(model, 14, 1, 0);
    write_service(model, 70, 14, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 1000, 0, 100 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(70, 16'hFFFE, 801));
    check("backlog rounds up", model.stored_backlog(70), 101);
    model.upstream_record(0, report(70, 16'h0001, 1600));
    check("newer after the wrap", model.stored_backlog(70), 200);
    model.upstream_record(0, report(70, 16'hFFFF, 8000));
    check("stale keeps the backlog", model.stored_backlog(70), 200);
    check("stale count", model.report_counter(2), 1);
    check("accepted count", model.report_counter(4), 2);
    check("stale event", model.has_event(EVT_REPORT_DROPPED, 2), 1);

    // Drop a report with reserved bits and one for an unknown queue
    record = report(70, 16'h0002, 80);
    record[32] = 1'b1;
    model.upstream_record(0, record);
    model.upstream_record(0, report(71, 16'h0002, 80));
    check("malformed count", model.report_counter(0), 1);
    check("unknown count", model.report_counter(1), 1);
    check("backlog unchanged", model.stored_backlog(70), 200);
  endtask

  // Residuals -2, -3, -3 from frames 102 to 104 reach a count of 2, so EqD 3 goes into frame 108
  task automatic case_equalization();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];
    int unsigned words[int unsigned];

    $display("case equalization: filter, F + 2 rule and a blocked ONU");
    model = setup(1);
    write_profile(model, 1, 2, 4, 1, 5, 4, 2);
    write_onu(model, 15, 1, 1);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 80, 0, 0, 15, 5000, 50);
    model.host_write(FILTER_COUNT, 2);
    words[102] = 4998;
    words[103] = 4997;
    words[104] = 4997;
    start(model);
    model.map_outcome(0, 102, 0);
    for (int r = 101; r <= 106; r++) begin
      model.frame_tick(r);
      model.map_outcome(0, r + 2, 0);
      if (words.exists(r)) model.delimiter(0, r, words[r]);
    end
    check("tracked residual", model.residual_at(0, 15, 105), -3);

    model.get_map(0, 107, records);
    expected = '{header(MAP_NORMAL, 1, 107), grant(80, 15, 5000, 50, 1, FIXED_FIRST)};
    check_records("map of 107 has no update yet", records, expected);
    model.get_map(0, 108, records);
    expected = '{header(MAP_NORMAL, 1, 108), eqd_record(15, 3, 108)};
    check_records("map of 108 has the update and no burst", records, expected);
    check("fixed dropped event", model.has_event(EVT_FIXED_DROPPED, 80), 1);
    check("committed EqD", model.eqd(0, 15), 3);
    check("residual from 108", model.residual_at(0, 15, 108), 0);
    check("residual before 108", model.residual_at(0, 15, 107), -3);
  endtask

  // The fallback keeps the header, the EqD record and the fixed grant, and refunds queue 91
  task automatic case_fallback();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];
    elw_expected_t arrivals[$];

    $display("case fallback: content and replay");
    model = setup(1);
    write_onu(model, 16, 1, 0);
    write_onu(model, 18, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 90, 0, 0, 16, 3000, 200);
    write_service(model, 91, 18, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 1000, 100 << 8, 100 << 8);
    model.host_write(16'h3800 + 4 * 17, 5);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(91, 99, 800));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);

    model.get_map(0, 102, records);
    expected = '{
        header(MAP_NORMAL, 3, 102),
        eqd_record(17, 5, 102),
        grant(91, 18, 21, 100, 0, FIRST),
        grant(90, 16, 3000, 200, 0, FIXED_FIRST)
    };
    check_records("normal map", records, expected);
    model.get_fallback(0, 102, records);
    expected = '{
        header(MAP_FALLBACK, 2, 102),
        eqd_record(17, 5, 102),
        grant(90, 16, 3000, 200, 0, FIXED_FIRST)
    };
    check_records("fallback map", records, expected);

    model.map_outcome(0, 102, 1);
    model.get_expected(0, 102, arrivals);
    check("expected arrivals", arrivals.size(), 1);
    check("arrival word", arrivals[0].word, 3000);
    check("arrival length", arrivals[0].length, 200);
    check("rx reset offset", arrivals[0].rx_reset_offset, 16);
    check("refund of queue 91", model.pending_refund(91), 100);
    check("EqD committed", model.eqd(0, 17), 5);
    check("granted bytes of queue 90", model.granted_bytes[90], 1600);
  endtask

  // A lost map refunds every grant and queues its EqD update again for the next frame
  task automatic case_lost();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case lost: refunds and the update comes back");
    model = setup(1);
    write_onu(model, 16, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 90, 0, 0, 16, 3000, 200);
    model.host_write(16'h3800 + 4 * 17, 5);
    start(model);
    model.map_outcome(0, 102, 2);
    check("refund of queue 90", model.pending_refund(90), 200);
    check("EqD unchanged", model.eqd(0, 17), 0);
    model.frame_tick(101);
    model.get_map(0, 103, records);
    expected = '{
        header(MAP_NORMAL, 2, 103),
        eqd_record(17, 5, 103),
        grant(90, 16, 3000, 200, 0, FIXED_FIRST)
    };
    check_records("map of 103", records, expected);
  endtask

  // Queues 100 and 101 are not granted after 102, so receiver frame 104 clears 100 and 16 words
  task automatic case_in_flight();
    elw_model model;
    int unsigned expected[int unsigned];

    $display("case in flight: loss two frames after the last grant, and polling");
    model = setup(1);
    write_onu(model, 20, 1, 0);
    write_onu(model, 21, 1, 0);
    write_service(model, 100, 20, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 1000, 100 << 8, 100 << 8);
    write_service(model, 101, 21, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 1000, 0, 50 << 8);
    model.host_write(16'h0030, {16'd16, 16'd5});
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(100, 99, 8000));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
    check("queue 100 granted", model.granted_dynamic(100), 100);

    // Report 100 words behind the grant, so demand drops to zero
    model.upstream_record(0, report(100, 101, 800));
    check("in flight kept", model.words_in_flight(100), 100);

    // Poll queue 101 every fifth frame with 16 words, after the loss rule has acted on queue 100
    expected = '{102: 16, 103: 0, 104: 0, 105: 0, 106: 0, 107: 16};
    check("poll of 102", model.granted_dynamic(101), expected[102]);
    for (int r = 101; r <= 105; r++) begin
      model.frame_tick(r);
      check($sformatf("poll of %0d", r + 2), model.granted_dynamic(101), expected[r+2]);
      if (r < 104) check($sformatf("queue 100 idle in %0d", r + 2), model.granted_dynamic(100), 0);
      if (r == 104) check("queue 100 granted again in 106", model.granted_dynamic(100), 100);
    end
    check("lost words of both queues", model.report_counter(3), 100 + 16);
    check("lost event", model.has_event(EVT_INFLIGHT_LOST, 100), 1);
  endtask

  // A restart at receiver frame 0 builds frame 2 with every stored report forgotten, from buckets,
  // deficits and pointers at their fixed values
  task automatic case_restart();
    elw_model model;
    bucket_t  bucket;

    $display("case restart: a new timeline after a word reset");
    model = setup(1);
    write_onu(model, 22, 1, 0);
    write_service(model, 110, 22, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 1000, 100 << 8, 300 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(110, 99, 8000));
    model.host_write(CONTROL, 1);
    model.frame_tick(100);
    model.frame_tick(101);
    check("built before restart", model.last_built_frame(), 103);
    check("round start moved before restart", model.round_start[0], 111);
    model.word_restart();
    check("restart event", model.has_event(EVT_TIMELINE_RESTART, 0), 1);
    model.bucket(110, bucket);
    check("credit emptied", bucket.credit, 0);
    check("allowance emptied", bucket.allowance, 0);
    check("fixed credit at the burst size", bucket.fixed_credit, 1000 << 8);
    check("deficit cleared", model.queue_deficit(110), 0);
    check("assured start at queue 0", model.assured_start, 0);
    check("round starts at queue 0", model.round_start[0] + model.round_start[1], 0);
    model.frame_tick(0);
    check("credit refilled from zero", model.credit_words(110), 300);
    check("built after restart", model.last_built_frame(), 2);
    check("demand forgotten", model.queue_demand(110), 0);
    check("in flight cleared", model.words_in_flight(110), 0);
    check("old map gone", model.has_map(0, 103), 0);
  endtask

  // The burst of ONU 41 in the map of 102 starts at word 48602, which is word 2 of frame 103
  task automatic case_map_frame();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];
    elw_expected_t arrivals[$];

    $display("case map frame: a burst past the frame end belongs to its map");
    model = setup(1);
    write_onu(model, 40, 1, 0);
    write_onu(model, 41, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 300, 1, 0, 40, 21, 48559);
    write_service(model, 301, 41, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 100, 0, 10 << 8);
    model.host_write(REPORT_POLL, {16'd10, 16'd2});
    model.host_write(FILTER_COUNT, 2);
    start(model);
    model.map_outcome(0, 102, 0);

    // Even frames hold the fixed footprint [0,48581), so the 10 polled words open at 48581
    model.get_map(0, 102, records);
    expected = '{
        header(MAP_NORMAL, 2, 102),
        grant(300, 40, 21, 48559, 0, FIXED_FIRST),
        grant(301, 41, 48602, 10, 0, FIRST)
    };
    check_records("map of 102", records, expected);
    model.get_expected(0, 102, arrivals);
    check("expected arrivals", arrivals.size(), 2);
    check("arrival frame", arrivals[1].frame, 103);
    check("arrival word", arrivals[1].word, 2);
    check("arrival map frame", arrivals[1].map_frame, 102);

    // Residuals -1 from the maps of 102 and 104 complete the filter in receiver frame 105.
    // Counting F + 2 from map frame 104 puts the update into the build at tick 106, frame 108.
    // Pulses in the first words of a frame come before the commit of the map built at its tick.
    for (int r = 101; r <= 111; r++) begin
      model.frame_tick(r);
      case (r)
        103: model.delimiter(0, 103, 1);
        105: model.delimiter(0, 105, 1);
        107: model.delimiter(0, 107, 1);
        109: model.delimiter(0, 109, 2);
        110: model.host_write(EQD_TABLE + 4 * 41, 2);
        111: model.delimiter(0, 111, 3);
        default: ;
      endcase
      model.map_outcome(0, r + 2, 0);
    end
    model.get_map(0, 107, records);
    expected = '{header(MAP_NORMAL, 0, 107)};
    check_records("map of 107 has no update", records, expected);
    model.get_map(0, 108, records);
    expected = '{
        header(MAP_NORMAL, 3, 108),
        eqd_record(41, 1, 108),
        grant(300, 40, 21, 48559, 0, FIXED_FIRST),
        grant(301, 41, 48602, 10, 0, FIRST)
    };
    check_records("map of 108 has the update", records, expected);

    // The host update takes effect in 113, and the burst of map 112 in frame 113 keeps +1
    model.get_map(0, 113, records);
    expected = '{header(MAP_NORMAL, 1, 113), eqd_record(41, 2, 113)};
    check_records("map of 113 has the host update", records, expected);
    check("residual of map 112", model.residual_at(0, 41, 112), 1);
    check("residual of map 113", model.residual_at(0, 41, 113), 0);
  endtask

  // With a filter count of 1, the update from map 102 waits until tick 104 and map 103 is ignored
  task automatic case_waiting();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case waiting: residuals are ignored while an update waits");
    model = setup(1);
    write_profile(model, 1, 2, 4, 1, 5, 4, 2);
    write_onu(model, 15, 1, 1);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 80, 0, 0, 15, 5000, 50);
    model.host_write(FILTER_COUNT, 1);
    start(model);
    model.map_outcome(0, 102, 0);
    for (int r = 101; r <= 107; r++) begin
      model.frame_tick(r);
      model.map_outcome(0, r + 2, 0);
      if (r >= 102) model.delimiter(0, r, (r < 106) ? 4999 : 5000);
    end

    model.get_map(0, 106, records);
    expected = '{
        header(MAP_NORMAL, 2, 106),
        eqd_record(15, 1, 106),
        grant(80, 15, 5000, 50, 1, FIXED_FIRST)
    };
    check_records("map of 106 has the update", records, expected);
    model.get_map(0, 107, records);
    expected = '{header(MAP_NORMAL, 1, 107), grant(80, 15, 5000, 50, 1, FIXED_FIRST)};
    check_records("map of 107 has no second update", records, expected);
    check("committed EqD", model.eqd(0, 15), 1);
    check("residual after the update", model.residual(0, 15), 0);
  endtask

  // ONU 17's update from the lost map of 102 goes ahead of ONU 19's host write
  task automatic case_lost_order();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case lost order: a lost map's updates go first");
    model = setup(1);
    write_onu(model, 16, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 90, 0, 0, 16, 3000, 200);
    model.host_write(EQD_TABLE + 4 * 17, 5);
    start(model);
    model.host_write(EQD_TABLE + 4 * 19, 7);
    model.map_outcome(0, 102, 2);
    model.frame_tick(101);
    model.get_map(0, 103, records);
    expected = '{
        header(MAP_NORMAL, 3, 103),
        eqd_record(17, 5, 103),
        eqd_record(19, 7, 103),
        grant(90, 16, 3000, 200, 0, FIXED_FIRST)
    };
    check_records("map of 103", records, expected);
  endtask

  // EqD 1 less a residual of +2 would be -1, so the update of map 106 carries 0
  task automatic case_eqd_floor();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case EqD floor: an update below 0 sets 0");
    model = setup(1);
    write_onu(model, 20, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 110, 0, 0, 20, 5000, 50);
    model.host_write(EQD_TABLE + 4 * 20, 1);
    model.host_write(FILTER_COUNT, 1);
    start(model);
    model.map_outcome(0, 102, 0);
    for (int r = 101; r <= 104; r++) begin
      model.frame_tick(r);
      model.map_outcome(0, r + 2, 0);
      if (r == 102) model.delimiter(0, 102, 5002);
    end
    model.get_map(0, 106, records);
    expected = '{
        header(MAP_NORMAL, 2, 106),
        eqd_record(20, 0, 106),
        grant(110, 20, 5000, 50, 0, FIXED_FIRST)
    };
    check_records("map of 106 floors the EqD", records, expected);
  endtask

  // One ONU with a fixed burst of 50 words at 5000 in every frame, started with map 102 committed
  function automatic elw_model fixed_onu_setup(int onu, int queue, int filter_count);
    elw_model model;
    model = setup(1);
    write_onu(model, onu, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, queue, 0, 0, onu, 5000, 50);
    model.host_write(FILTER_COUNT, filter_count);
    start(model);
    model.map_outcome(0, 102, 0);
    return model;
  endfunction

  // A residual of -1 before a host write and one after it reach the count of 2 together
  task automatic case_host_filter();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case host filter: a host write keeps the filter");
    model = fixed_onu_setup(21, 111, 2);
    for (int r = 101; r <= 107; r++) begin
      model.frame_tick(r);
      model.map_outcome(0, r + 2, 0);
      if (r >= 102 && r <= 105) model.delimiter(0, r, 4999);
      if (r == 102) model.host_write(EQD_TABLE + 4 * 21, 4);
    end

    // Maps 103 and 104 precede the host update of 105 and do not count
    model.get_map(0, 105, records);
    expected = '{
        header(MAP_NORMAL, 2, 105),
        eqd_record(21, 4, 105),
        grant(111, 21, 5000, 50, 0, FIXED_FIRST)
    };
    check_records("map of 105 has the host update", records, expected);
    model.get_map(0, 109, records);
    expected = '{
        header(MAP_NORMAL, 2, 109),
        eqd_record(21, 5, 109),
        grant(111, 21, 5000, 50, 0, FIXED_FIRST)
    };
    check_records("map of 109 has the filter update", records, expected);
  endtask

  // EqD notices for 104 and 105 commit before any burst of map 104 matches, so 104 reads 0
  task automatic case_two_updates();
    elw_model model;

    $display("case two updates: the earlier effective frame keeps its zero residual");
    model = fixed_onu_setup(24, 112, 15);
    for (int r = 101; r <= 103; r++) begin
      model.frame_tick(r);
      if (r >= 102) model.delimiter(0, r, 4999);
      if (r <= 102) model.host_write(EQD_TABLE + 4 * 24, r - 100);
      model.map_outcome(0, r + 2, 0);
    end
    check("residual of map 103", model.residual_at(0, 24, 103), -1);
    check("residual of map 104", model.residual_at(0, 24, 104), 0);
    check("residual of map 105", model.residual_at(0, 24, 105), 0);
    check("committed EqD", model.eqd(0, 24), 2);
  endtask

  // ONU 26 with an update of its EqD in the map of 104
  function automatic elw_model commit_setup();
    elw_model model;
    model = fixed_onu_setup(26, 113, 15);
    model.frame_tick(101);
    model.map_outcome(0, 103, 0);
    model.host_write(EQD_TABLE + 4 * 26, 7);
    model.frame_tick(102);
    return model;
  endfunction

  // The map of 104 commits 64 words before the burst of map 102 arrives at 4999, so that match
  // leaves the residual of map 103 at 0. In the 64 words after the commit the match may count or
  // not, and an abort after the tlast beat makes it count.
  task automatic case_commit_timing();
    elw_model model;
    longint pulse;
    int other;

    $display("case commit timing: tracking stops when the map's tlast beat is accepted");
    pulse = 102 * longint'(WORDS_PER_FRAME) + 4999;
    model = commit_setup();
    model.map_committed(0, 104, pulse - 64);
    model.delimiter(0, 102, 4999);
    check("residual of map 103 after the commit", model.residual_at(0, 26, 103), 0);
    check("no other residual 64 words after the commit", model.residual_other(0, 26, 103, other),
          0);
    model.frame_tick(103);
    model.map_outcome(0, 104, 0);
    check("residual of map 103 at the outcome", model.residual_at(0, 26, 103), 0);
    check("residual of map 104", model.residual_at(0, 26, 104), 0);
    check("committed EqD", model.eqd(0, 26), 7);

    // A match 63 words after the commit is settled by the receiver
    model = commit_setup();
    model.map_committed(0, 104, pulse - 63);
    model.delimiter(0, 102, 4999);
    check("residual of map 103 left out", model.residual_at(0, 26, 103), 0);
    check("other residual of map 103", model.residual_other(0, 26, 103, other), 1);
    check("other residual of map 103 value", other, -1);
    check("no other residual of map 104", model.residual_other(0, 26, 104, other), 0);
    model.settle_undecided(0, 26, 1);
    check("residual of map 103 taken", model.residual_at(0, 26, 103), -1);
    check("settled", model.residual_other(0, 26, 103, other), 0);

    // Abort after the tlast beat, then commit the fallback
    model = commit_setup();
    model.map_committed(0, 104, pulse - 1000);
    model.delimiter(0, 102, 4999);
    model.map_aborted(0, 104);
    check("residual of map 103 after the abort", model.residual_at(0, 26, 103), -1);
    model.map_committed(0, 104, pulse + 1000);
    model.frame_tick(103);
    model.map_outcome(0, 104, 1);
    check("residual of map 103 after the fallback", model.residual_at(0, 26, 103), -1);
    check("residual of map 104 after the fallback", model.residual_at(0, 26, 104), 0);
  endtask

  // Position of the first event of a kind and identifier, or -1
  function automatic int event_position(elw_model model, event_type_e kind, int unsigned id);
    foreach (model.events[i])
    if (model.events[i].kind == kind && model.events[i].id == id) return i;
    return -1;
  endfunction

  // ONU 30 on channel 0 and ONU 31 on channel 1, each with an EqD update in the map of 102
  function automatic elw_model two_channel_updates();
    elw_model model;
    model = setup(2);
    write_onu(model, 30, 1, 0);
    write_onu(model, 31, 2, 0);
    model.host_write(EQD_TABLE + 4 * 30, 5);
    model.host_write(EQD_TABLE + 16'h400 + 4 * 31, 6);
    start(model);
    return model;
  endfunction

  // EVT_EQD_UPDATE comes with the table write when the tlast beat is accepted, after the
  // EVT_MAP_FALLBACK of a fallback, and an abort after the tlast beat takes both back
  task automatic case_eqd_events();
    elw_model model;

    $display("case eqd events: the update event and the table write come with the commit");
    model = commit_setup();
    check("no update event at the build", model.event_count(EVT_EQD_UPDATE, 26), 0);
    model.map_committed(0, 104, 1000, 0, 500);
    check("update event at the commit", model.event_count(EVT_EQD_UPDATE, 26), 1);
    check("EqD written at the commit", model.eqd(0, 26), 7);
    model.map_aborted(0, 104);
    check("update event taken back by the abort", model.event_count(EVT_EQD_UPDATE, 26), 0);
    check("EqD restored by the abort", model.eqd(0, 26), 0);
    model.map_committed(0, 104, 2000, 1, 700);
    model.frame_tick(103);
    model.map_outcome(0, 104, 1);
    check("one fallback event", model.event_count(EVT_MAP_FALLBACK, 0), 1);
    check("one update event", model.event_count(EVT_EQD_UPDATE, 26), 1);
    check("fallback event before the update event", event_position(model, EVT_MAP_FALLBACK, 0
          ) < event_position(model, EVT_EQD_UPDATE, 26), 1);

    // A lost map raises no update event, and the map that takes the update again raises one
    model = commit_setup();
    model.map_outcome(0, 104, 2);
    check("no update event for a lost map", model.event_count(EVT_EQD_UPDATE, 26), 0);
    check("EqD kept after the loss", model.eqd(0, 26), 0);
    model.frame_tick(103);
    model.map_outcome(0, 105, 0);
    check("update event of the next map", model.event_count(EVT_EQD_UPDATE, 26), 1);
    check("EqD written by the next map", model.eqd(0, 26), 7);

    // Commits of both channels in one cycle leave channel 0 first, in two cycles in time order
    model = two_channel_updates();
    model.map_committed(1, 102, 1000, 0, 900);
    model.map_committed(0, 102, 1000, 0, 900);
    check("channel 0 first in one cycle", event_position(model, EVT_EQD_UPDATE, 30
          ) < event_position(model, EVT_EQD_UPDATE, 31), 1);
    model = two_channel_updates();
    model.map_committed(1, 102, 1000, 0, 900);
    model.map_committed(0, 102, 1001, 0, 1800);
    check("time order across cycles", event_position(model, EVT_EQD_UPDATE, 31) < event_position(
          model, EVT_EQD_UPDATE, 30), 1);
  endtask

  // The fallback of 118 keeps the fixed burst and replays no window
  task automatic case_fallback_window();
    elw_model model;
    elw_expected_t arrivals[$];

    $display("case fallback window: a fallback carries no quiet window");
    model = discovery_setup(32'h0000_0101, 20000, 500);
    write_fixed_onu(model);
    start(model);
    tick_range(model, 101, 117);
    model.get_expected(0, 118, arrivals);
    check("normal replay", arrivals.size(), 2);
    check("normal replay has the window", arrivals[0].window, 1);
    model.map_outcome(0, 118, 1);
    model.get_expected(0, 118, arrivals);
    check("fallback replay", arrivals.size(), 1);
    check("fallback replay has no window", arrivals[0].window, 0);
    check("fallback replay word", arrivals[0].word, 30000);

    // A build overrun is reported as a lost frame, so every grant comes back
    model.map_outcome(0, 119, 2);
    check("overrun refunds the fixed grant", model.pending_refund(10), 1000);
  endtask

  // Discovery every 4 frames starts at 118, and again at 18 after a restart at receiver frame 0
  task automatic case_discovery_restart();
    elw_model model;
    window_t  window;

    $display("case discovery restart: the cadence restarts, and a period of 0 means 1");
    model = discovery_setup(32'h0000_0401, 20000, 100);
    start(model);
    model.frame_tick(101);
    model.planned_window(0, 118, window);
    check("118 is a discovery frame", window.valid && window.discovery, 1);
    model.planned_window(0, 119, window);
    check("119 has no window", window.valid, 0);

    model.word_restart();
    tick_range(model, 0, 4);
    model.planned_window(0, 18, window);
    check("18 is a discovery frame", window.valid && window.discovery, 1);
    model.planned_window(0, 19, window);
    check("19 has no window", window.valid, 0);
    model.planned_window(0, 22, window);
    check("22 is a discovery frame", window.valid && window.discovery, 1);

    model = discovery_setup(32'h0000_0001, 20000, 100);
    start(model);
    model.frame_tick(101);
    model.frame_tick(102);
    for (int f = 118; f <= 120; f++) begin
      model.planned_window(0, f, window);
      check($sformatf("%0d is a discovery frame at period 0", f), window.valid && window.discovery,
            1);
    end
  endtask

  // Toggling enable between ticks keeps building 103, while a disabled tick restarts at R + L,
  // forgets the planned windows and restarts the discovery cadence
  task automatic case_enable_toggle();
    elw_model model;
    window_t  window;

    $display("case enable toggle: only a disabled tick restarts the count");
    model = discovery_setup(32'h0000_0401, 20000, 100);
    start(model);
    model.host_write(CONTROL, 0);
    model.host_write(CONTROL, 1);
    model.frame_tick(101);
    check("built after a toggle", model.last_built_frame(), 103);
    model.planned_window(0, 118, window);
    check("window of 118 kept", window.valid, 1);
    model.planned_window(0, 119, window);
    check("119 has no window", window.valid, 0);

    model.host_write(CONTROL, 0);
    model.frame_tick(102);
    model.host_write(CONTROL, 1);
    model.frame_tick(103);
    check("built after a disabled tick", model.last_built_frame(), 105);
    model.planned_window(0, 118, window);
    check("window of 118 forgotten by the build that restarts the count", window.valid, 0);
    model.planned_window(0, 121, window);
    check("121 is a discovery frame", window.valid && window.discovery, 1);
  endtask

  // A report exactly 2^15 frames behind the receiver frame has aged, one ahead of it has not
  task automatic case_frame_compare();
    elw_model model;

    $display("case frame compare: the 2^15 distance counts as older");
    model = setup(1);
    write_onu(model, 22, 1, 0);
    write_service(model, 120, 22, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 1000, 0, 0);
    write_service(model, 121, 22, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 1000, 0, 0);
    model.host_write(AGE_LIMIT, 200);
    model.commit_accepted();
    model.frame_tick(16);
    model.upstream_record(0, report(120, 16, 8000));
    model.upstream_record(0, report(121, 16 + 32768 + 5, 8000));
    model.host_write(CONTROL, 1);
    model.frame_tick(16 + 32768);
    check("aged at 2^15", model.queue_demand(120), 0);
    check("ahead never ages", model.queue_demand(121), 1000);
  endtask

  // Byte offsets are ignored, and a write that only sets reserved bits changes nothing
  task automatic case_host_bits();
    elw_model model;

    $display("case host bits: byte offset and reserved bits");
    model = setup(1);
    write_onu(model, 23, 1, 0);
    write_service(model, 130, 23, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 1000, 0, 100 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.host_write(CONTROL + 3, 1);
    model.frame_tick(100);
    check("enabled through byte 3", model.last_built_frame(), 102);
    check("credit of 102", model.credit_words(130), 100);
    model.host_write(16'h8000 + 16 * 130 + 4, 32'hFF00_0000);
    model.commit_accepted();
    model.frame_tick(101);
    check("credit of 103 kept", model.credit_words(130), 200);
  endtask

  // Fronthaul queue 200 has entries at 10000 and 30000 in every frame, queue 202 one at 20000
  // in frame 118 under the discovery window [19990,20040), and both refill 200 words a frame.
  function automatic elw_model coop_setup();
    elw_model model;
    model = discovery_setup(32'h0000_4001, 19990, 50);
    write_onu(model, 30, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FRONTHAUL, 200, 0, 0, 30, 10000, 100);
    write_periodic(model, 0, 1, PERIODIC_FRONTHAUL, 202, 7, 118, 30, 20000, 100);
    write_periodic(model, 0, 2, PERIODIC_FRONTHAUL, 200, 0, 0, 30, 30000, 100);
    write_service(model, 200, 30, TIER_FRONTHAUL, POLICY_CH0, 1, 0, 1000, 0, 200 << 8);
    write_service(model, 202, 30, TIER_FRONTHAUL, POLICY_CH0, 1, 0, 1000, 0, 200 << 8);
    start(model);
    model.frame_tick(101);
    return model;
  endfunction

  // Each check passes the ones before it and would fail a later one
  task automatic case_coop_checks();
    elw_model model;
    bit [63:0] head;
    bit [63:0] tail;
    bit [63:0] got;

    $display("case cooperative checks: every reason in check order");
    model = coop_setup();
    head  = request_head(1, 200, 800);
    tail  = request_tail(1000, 926441);

    got   = model.du_request(head, 1, tail, 1);
    check_verdict("tlast on beat 0", got, verdict(1, 200, REASON_MALFORMED));
    got = model.du_request(head, 0, tail, 0);
    check_verdict("no tlast on beat 1", got, verdict(1, 200, REASON_MALFORMED));
    got = model.du_request(head | 64'h0000_0001_0000_0000, 0, tail, 1);
    check_verdict("reserved bit of beat 0", got, verdict(1, 200, REASON_MALFORMED));
    got = model.du_request(head, 0, tail | 64'h0000_0000_4000_0000, 1);
    check_verdict("reserved bit of beat 1", got, verdict(1, 200, REASON_MALFORMED));
    got = model.du_request(head, 0, request_tail(1000, 1_000_000_000), 1);
    check_verdict("nanoseconds out of range", got, verdict(1, 200, REASON_MALFORMED));
    got = model.du_request(request_head(2, 201, 0), 0, tail, 1);
    check_verdict("zero bytes for an unknown queue", got, verdict(2, 201, REASON_MALFORMED));
    got = model.du_request(request_head(3, 201, 800), 0, tail, 1);
    check_verdict("unknown queue without time", got, verdict(3, 201, REASON_UNKNOWN_QUEUE));
    got = model.du_request(request_head(4, 200, 800), 0, request_tail(999, 0), 1);
    check_verdict("no snapshot yet", got, verdict(4, 200, REASON_TIME_INVALID));

    model.time_snapshot(1, 0, 101, 0, 1000, 0, 0);
    model.step_crossing(1);
    got = model.du_request(request_head(5, 200, 800), 0, request_tail(999, 0), 1);
    check_verdict("step crossing", got, verdict(5, 200, REASON_TIME_STEPPED));
    model.step_crossing(0);

    // 8000 bytes need 1000 words against a mirror of 400
    got = request(model, 6, 200, 8000, -1);
    check_verdict("deadline 1 ns past", got, verdict(6, 200, REASON_DEADLINE_PAST));
    got = request(model, 7, 200, 8000, (longint'(1) << 31) + 1);
    check_verdict("2^31 + 1 ns away", got, verdict(7, 200, REASON_BEYOND_HORIZON));
    got = request(model, 8, 200, 8000, longint'(1) << 31);
    check_verdict("2^31 ns away", got, verdict(8, 200, REASON_RATE_EXCEEDED));

    // 808 bytes need 101 words, more than any occurrence holds
    got = request(model, 9, 200, 808, 926441);
    check_verdict("longer than the entry", got, verdict(9, 200, REASON_NO_ROOM));

    // 50000 ns give 19440 words, which ends before frame 104 opens
    got = request(model, 10, 200, 80, 50000);
    check_verdict("no occurrence by the deadline", got, verdict(10, 200, REASON_DEADLINE_PAST));

    // At receiver frame 102 the horizon reaches 118, where queue 202 sits under the window
    model.frame_tick(102);
    model.time_snapshot(1, 0, 102, 0, 1000, 0, 0);
    got = request(model, 11, 202, 80, longint'(1) << 31);
    check_verdict("only a blocked occurrence", got, verdict(11, 202, REASON_BLOCKED));
    check("nothing outstanding", model.outstanding_words(202), 0);
  endtask

  // With the snapshot at word 0 of frame 101, 926441 ns give 360200 words, word 20000 of 108,
  // and 426441 ns give 165800 words, word 20000 of 104.
  task automatic case_coop_booking();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];
    bit [63:0] got;
    bit [63:0] wanted;
    bucket_t state;

    $display("case cooperative booking: latest occurrence, outstanding count and debit");
    model = coop_setup();
    model.time_snapshot(1, 0, 101, 0, 1000, 0, 0);
    check("mirror of 103", model.credit_mirror(200), 400);

    got = request(model, 1, 200, 400, 926441);
    wanted = verdict(1, 200, REASON_ADMITTED, 0, 108, 10000);
    check_verdict("50 words go to the latest fit", got, wanted);
    check("deadline word", model.last_deadline_word, 101 * 48600 + 360200);
    got = request(model, 2, 200, 480, 926441);
    wanted = verdict(2, 200, REASON_ADMITTED, 0, 107, 30000);
    check_verdict("60 more words move to 107", got, wanted);
    got = request(model, 3, 200, 64, 426441);
    check_verdict("8 words in 104", got, verdict(3, 200, REASON_ADMITTED, 0, 104, 10000));
    check("booked in 108", model.booked_words(0, 108, 0), 50);
    check("outstanding", model.outstanding_words(200), 118);

    // The mirror of 400 less 118 outstanding leaves 282 words, and 2300 bytes need 288
    got = request(model, 4, 200, 2300, 926441);
    check_verdict("rate with the outstanding count", got, verdict(4, 200, REASON_RATE_EXCEEDED));
    got = request(model, 5, 200, 2256, 926441);
    check_verdict("282 words pass the rate check", got, verdict(5, 200, REASON_NO_ROOM));

    // Seal 104 with 8 words at 10000 and nothing at 30000
    model.frame_tick(102);
    model.get_map(0, 104, records);
    expected = '{header(MAP_NORMAL, 1, 104), grant(200, 30, 10000, 8, 0, FRONTHAUL_FIRST)};
    check_records("map of 104", records, expected);
    check("mirror of 104", model.credit_mirror(200), 600);
    check("outstanding after the seal", model.outstanding_words(200), 118);

    // The sweep of 105 debits the 8 sealed words from 800
    model.frame_tick(103);
    model.bucket(200, state);
    check("credit of 105", state.credit, 792 << 8);
    check("mirror of 105", model.credit_mirror(200), 792);
    check("outstanding after the debit", model.outstanding_words(200), 110);
    check("in flight", model.words_in_flight(200), 8);
    model.get_map(0, 105, records);
    expected = '{header(MAP_NORMAL, 0, 105)};
    check_records("map of 105 has no booking", records, expected);
  endtask

  // The 926441 ns deadline moves with the trim, and the margin comes off at the next tick
  task automatic case_coop_trim();
    elw_model model;
    bit [63:0] got;

    $display("case cooperative trim: the first-order correction and the margin");
    model = coop_setup();

    // Trim 2^30 gives r = 417470821 and a factor of 1507570630, so 325188 words, 107:33588
    model.time_snapshot(1, 0, 101, 0, 1000, 0, 1 << 30);
    got = request(model, 1, 200, 80, 926441);
    check_verdict("trim 2^30", got, verdict(1, 200, REASON_ADMITTED, 0, 107, 30000));
    check("deadline word at trim 2^30", model.last_deadline_word, 101 * 48600 + 325188);

    // Trim -2^30 gives r = -417470822 and a factor of 1832195941, so 395211 words, 109:6411
    model.time_snapshot(1, 0, 101, 0, 1000, 0, -(1 << 30));
    got = request(model, 2, 200, 80, 926441);
    check_verdict("trim -2^30", got, verdict(2, 200, REASON_ADMITTED, 0, 108, 30000));
    check("deadline word at trim -2^30", model.last_deadline_word, 101 * 48600 + 395211);

    // A margin of 20000 words moves 109:20000 to 109:0, and the request's words follow the 10
    // words booked in 108 before it
    model.host_write(FRONTHAUL_MARGIN, 20000);
    model.frame_tick(102);
    model.time_snapshot(1, 0, 102, 0, 1000, 0, 0);
    got = request(model, 3, 200, 80, 926441);
    check_verdict("margin", got, verdict(3, 200, REASON_ADMITTED, 0, 108, 30010));
    check("deadline word with the margin", model.last_deadline_word, 109 * 48600);
    check("booked in 108", model.booked_words(0, 108, 2), 20);
  endtask

  // Book 8 words of queue 200 into frame 104, which the tick of 102 seals
  function automatic elw_model coop_sealed_104();
    elw_model model;
    bit [63:0] got;
    model = coop_setup();
    model.time_snapshot(1, 0, 101, 0, 1000, 0, 0);
    got = request(model, 1, 200, 64, 426441);
    check_verdict("8 words in 104", got, verdict(1, 200, REASON_ADMITTED, 0, 104, 10000));
    model.frame_tick(102);
    return model;
  endfunction

  // Bookings lost with a map, dropped by a fallback and cleared by a restart each count one miss
  task automatic case_coop_lost();
    elw_model model;
    bit [63:0] records[$];
    bit [63:0] expected[$];
    bit [63:0] got;

    $display("case cooperative loss: deadline misses and refunds");
    model = coop_sealed_104();
    model.map_outcome(0, 104, 2);
    check("refund of the lost booking", model.pending_refund(200), 8);
    check("miss of the lost map", model.queue_deadline_misses(200), 1);
    check("booking lost event", model.has_event(EVT_BOOKING_LOST, 200), 1);

    // Refill 600 to 800, then the debit of 8 and the refund of 8 cancel
    model.frame_tick(103);
    check("mirror after the loss", model.credit_mirror(200), 800);
    check("outstanding after the loss", model.outstanding_words(200), 0);
    check("in flight after the loss", model.words_in_flight(200), 0);

    model.time_snapshot(1, 0, 103, 0, 1000, 0, 0);
    got = request(model, 2, 200, 64, 426441);
    check_verdict("8 words in 106", got, verdict(2, 200, REASON_ADMITTED, 0, 106, 10000));
    model.frame_tick(104);
    model.map_outcome(0, 106, 1);
    model.get_fallback(0, 106, records);
    expected = '{header(MAP_FALLBACK, 0, 106)};
    check_records("fallback of 106 drops the booking", records, expected);
    check("miss of the fallback", model.queue_deadline_misses(200), 2);
    check("deadline miss event", model.has_event(EVT_DEADLINE_MISS, 200), 1);

    model.time_snapshot(1, 0, 104, 0, 1000, 0, 0);
    got = request(model, 3, 200, 64, 926441);
    check_verdict("8 words in 111", got, verdict(3, 200, REASON_ADMITTED, 0, 111, 10000));
    model.word_restart();
    check("miss of the restart", model.queue_deadline_misses(200), 3);
    check("booking cleared", model.booked_words(0, 111, 0), 0);
    check("outstanding after the restart", model.outstanding_words(200), 8);
    got = request(model, 4, 200, 64, 426441);
    check_verdict("time invalid after the restart", got, verdict(4, 200, REASON_TIME_INVALID));
  endtask

  // A restart at receiver frame 102 counts the booking sealed into the built map of 104 and the
  // open one of 109
  task automatic case_restart_sealed();
    elw_model model;
    bit [63:0] got;

    $display("case restart sealed: every booking after the receiver frame is a miss");
    model = coop_sealed_104();
    check("104 sealed", model.booked_words(0, 104, 0), 0);
    model.time_snapshot(1, 0, 102, 0, 1000, 0, 0);
    got = request(model, 2, 200, 64, 926441);
    check_verdict("8 words in 109", got, verdict(2, 200, REASON_ADMITTED, 0, 109, 10000));
    model.word_restart();
    check("misses of the restart", model.queue_deadline_misses(200), 2);
    check("miss events", model.event_count(EVT_DEADLINE_MISS, 200), 2);
  endtask

  // A discovery window of 80,000 words at 40,000 of 118 quiets all of 119 and [0, 22800) of 120
  task automatic case_slices();
    elw_model model;
    frame_slices_t slices;
    bit [63:0] records[$];
    bit [63:0] expected[$];

    $display("case slices: a window over three frames and the fixed entry under it");
    model = discovery_setup(32'h0000_0801, 40000, 80000);
    write_fixed_onu(model);
    start(model);
    tick_range(model, 101, 116);

    model.frame_slices(0, 118, slices);
    check("open slice of 118", slices.open.valid && slices.open.start == 40000, 1);
    check("open slice end of 118", slices.open_end, 48600);
    check("no tail in 118", slices.tail_end, 0);
    model.frame_slices(0, 119, slices);
    check("tail of 119", slices.tail_end, 48600);
    check("nothing opens in 119", slices.open.valid, 0);
    model.frame_slices(0, 120, slices);
    check("tail of 120", slices.tail_end, 22800);
    check("limit of 118 stops at the frame end", model.build_limit[0], 48600);

    // Send the window's length 80,000 as 1 in length_high and 14,464 in length
    model.get_map(0, 118, records);
    expected = '{
        header(MAP_NORMAL, 2, 118),
        grant(10, 1, 30000, 1000, 0, FIXED_FIRST),
        grant(0, 0, 40000, 14464, 0, WINDOW_FIRST) | 64'd1
    };
    check_records("map of 118 with a long window", records, expected);

    model.frame_tick(117);
    check("fixed entry of 119 suspended", model.suspended_count[0], 1);
    check("suspension event names the channel", model.has_event_data(EVT_ITEM_SUSPENDED, 10, 0), 1);
    check("suspended fixed words not preloaded", model.fixed_words[10], 0);
    model.get_map(0, 119, records);
    check_records("map of 119 is empty", records, '{header(MAP_NORMAL, 0, 119)});
    model.frame_tick(118);
    check("fixed entry of 120 kept", model.suspended_count[0], 1);
    check("ITEMS_SUSPENDED", model.counter_register(16'h0098), 1);
  endtask

  // Fronthaul queue 200 of ONU 1 crosses from word 48,100 of every odd frame into a forced
  // discovery window at word 200 of every even frame, built up to frame 104
  function automatic elw_model crossing_setup();
    elw_model model;
    model = discovery_setup(32'h0000_0201, 200, 2000);
    write_onu(model, 1, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FRONTHAUL, 200, 1, 1, 1, 48100, 1200);
    write_service(model, 200, 1, TIER_FRONTHAUL, POLICY_CH0, 1, 0, 4000, 0, 2000 << 8);
    start(model);
    tick_range(model, 101, 102);
    return model;
  endfunction

  // A footprint is judged against the next frame when it ends past 48,600 and against the frame
  // before when it starts below 0
  task automatic case_boundary();
    elw_model model;
    window_t window;
    bit [63:0] got;

    $display("case boundary: suspension across the frame boundary both ways");
    model = crossing_setup();
    check("both windows forced at a maximum deferral of 0", model.forced_count[0], 2);
    check("forced events", model.event_count(EVT_WINDOW_FORCED, 0), 2);
    check("nothing deferred", model.deferred_count[0], 0);

    // Skip the blocked occurrence of 117 for a request due by word 0 of 118
    check("117 blocked", model.occurrence_blocked(0, 117, model.periodic_active[0][0]), 1);
    check("115 free", model.occurrence_blocked(0, 115, model.periodic_active[0][0]), 0);
    check("119 blocked", model.occurrence_blocked(0, 119, model.periodic_active[0][0]), 1);
    model.time_snapshot(1, 0, 102, 0, 1000, 0, 0);
    got = request(model, 1, 200, 80, 2_000_000);
    check_verdict("latest free occurrence", got, verdict(1, 200, REASON_ADMITTED, 0, 115, 48100));
    model.planned_window(0, 120, window);
    check("120 opens at word 200", window.valid && window.start == 200, 1);
    tick_range(model, 103, 115);
    check("crossing occurrence of 117 suspended", model.suspended_count[0], 1);
    check("suspension of queue 200", model.has_event_data(EVT_ITEM_SUSPENDED, 200, 0), 1);

    model = discovery_setup(32'h0000_0101, 48000, 600);
    write_onu(model, 1, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 10, 300);
    start(model);
    tick_range(model, 101, 116);
    check("entry of 118 kept, with no window in 117", model.suspended_count[0], 0);
    check("limit of 118 from the head of 119", model.build_limit[0], 48600 - 11);
    model.frame_tick(117);
    check("entry of 119 meets the slice of 118", model.suspended_count[0], 1);
    check("nothing forced", model.forced_count[0], 0);
  endtask

  // A ranging window meeting the region of every frame is deferred twice and forced, and the
  // next request waits for the end of the first window and four free frames after it
  task automatic case_deferral();
    elw_model model;
    window_t window;
    bit [63:0] records[$];

    $display("case deferral: two deferrals, a forced window, waiting and a full queue");
    model = setup(1);
    write_onu(model, 1, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FRONTHAUL, 200, 0, 0, 1, 20000, 1000);
    write_service(model, 200, 1, TIER_FRONTHAUL, POLICY_CH0, 1, 0, 4000, 0, 2000 << 8);
    model.host_write(DISCOVERY, 32'h0002_0000);
    model.host_write(RANGING_WINDOW, {16'd65535, 16'd19000});
    check("channel 1 refused in the single build", model.ranging_refused(32'h0000_0107), 1);
    model.host_write(RANGING, 32'h0000_0007);
    model.host_write(RANGING, 32'h0000_0008);
    start(model);
    model.frame_tick(101);
    check("two deferrals", model.deferred_count[0], 2);
    check("deferral events", model.event_count(EVT_WINDOW_DEFERRED, 0), 2);
    model.frame_tick(102);
    check("forced at the third try", model.forced_count[0], 1);
    model.planned_window(0, 120, window);
    check("window of onu 7 in 120", window.valid && !window.discovery && window.onu == 7, 1);
    check("WINDOW_DEFERRED", model.counter_register(16'h0090), 2);
    check("WINDOW_FORCED", model.counter_register(16'h0094), 1);
    model.frame_tick(103);
    model.planned_window(0, 121, window);
    check("onu 8 waits for the end of the window", window.valid, 0);
    check("waiting is not a deferral", model.deferred_count[0], 2);
    tick_range(model, 104, 107);
    model.planned_window(0, 125, window);
    check("onu 8 waits four free frames after frame 121", window.valid, 0);
    check("spacing is not a deferral", model.deferred_count[0], 2);
    model.frame_tick(108);
    check("onu 8 deferred once", model.deferred_count[0], 3);

    for (int i = 0; i < 14; i++) model.host_write(RANGING, 32'h0000_0009);
    check("queue of 16", model.ranging_waiting(0), 16);
    check("a full queue refuses", model.ranging_refused(32'h0000_0009), 1);

    tick_range(model, 109, 118);
    model.get_map(0, 120, records);
    check("map of 120 holds only the window", records.size(), 2);
    check("window record", records[1], grant(0, 7, 19000, 65535, 0, 5'b00101));
    model.map_outcome(0, 120, 0);
    check("normal commit removes the request", model.ranging_waiting(0), 15);
    check("no requeue", model.event_count(EVT_RANGING_REQUEUED), 0);
  endtask

  // A fallback and a restart both return a planned request with an event
  task automatic case_requeue();
    elw_model model;
    window_t  window;

    $display("case requeue: fallback and restart return the request");
    model = setup(1);
    model.host_write(RANGING_WINDOW, {16'd500, 16'd1000});
    model.host_write(RANGING, 32'h0000_0009);
    start(model);
    tick_range(model, 101, 116);
    model.map_outcome(0, 118, 1);
    check("fallback requeues onu 9", model.has_event(EVT_RANGING_REQUEUED, 9), 1);
    check("request kept", model.ranging_waiting(0), 1);
    model.frame_tick(117);
    model.planned_window(0, 135, window);
    check("planned again into 135", window.valid && window.onu == 9, 1);
    model.word_restart();
    check("restart requeues it again", model.event_count(EVT_RANGING_REQUEUED, 9), 2);
    model.planned_window(0, 135, window);
    check("restart forgets the plan", window.valid, 0);
    check("request still queued", model.ranging_waiting(0), 1);
  endtask

  // Pulses at 1,500 of 118 and 100 of 119 measure 500 and 47,700, and a window without a
  // pulse reports silence once it ends
  task automatic case_ranging_result();
    elw_model model;
    elw_expected_t arrivals[$];

    $display("case ranging result: measurements across the boundary and silence");
    model = discovery_setup(32'h0000_0801, 1000, 70000);
    start(model);
    tick_range(model, 101, 116);
    model.get_expected(0, 118, arrivals);
    check("expected window length", arrivals[0].length, 70000);
    model.map_outcome(0, 118, 0);
    model.frame_tick(117);
    model.delimiter(0, 118, 1500);
    model.delimiter(0, 119, 100);
    check("result at 500", model.has_event_data(EVT_RANGING_RESULT, 0, 500), 1);
    check("result at 47700", model.has_event_data(EVT_RANGING_RESULT, 0, 47700), 1);
    tick_range(model, 118, 124);
    check("no silence for a measured window", model.event_count(EVT_RANGING_SILENT), 0);
    model.map_outcome(0, 126, 0);
    tick_range(model, 125, 128);
    check("silent window", model.has_event_data(EVT_RANGING_SILENT, 0, 0), 1);
  endtask

  // A window over all of 118 makes queue 5 take the assured words of 118 in 117 and again, from
  // the allowance kept, in 119
  task automatic case_window_service();
    elw_model model;

    $display("case window service: assured words on both sides of a quiet frame");
    model = discovery_setup(32'h0000_4001, 0, 48600);
    write_onu(model, 2, 1, 0);
    write_service(model, 5, 2, TIER_NON_ASSURED, POLICY_CH0, 0, 0, 6000, 2000 << 8, 4000 << 8);
    model.commit_accepted();
    model.frame_tick(99);
    model.upstream_record(0, report(5, 99, 32'h4000_0000));
    model.host_write(CONTROL, 1);
    tick_range(model, 100, 114);
    check("service interval", model.service_interval, 1);
    check("granted 2000 in 116", model.granted_dynamic(5), 2000);
    check("credit of 116 at the cap", model.credit_words(5), 6000);
    model.frame_tick(115);
    check("granted 4000 in 117, ahead of the window", model.granted_dynamic(5), 4000);
    check("allowance after 117", model.allowance[5], 0);
    model.frame_tick(116);
    check("nothing granted in 118", model.granted_dynamic(5), 0);
    check("allowance kept in 118", model.allowance[5], 2000 << 8);
    model.frame_tick(117);
    check("granted 4000 in 119, after the window", model.granted_dynamic(5), 4000);
    check("allowance after 119", model.allowance[5], 0);
    model.frame_tick(118);
    check("granted 2000 in 120", model.granted_dynamic(5), 2000);
  endtask

  // With 600 queues on one channel each queue is served every other frame, in its phase
  task automatic case_service_interval();
    elw_model model;
    int served_even;
    int served_odd;

    $display("case service interval: 600 queues share 512 records");
    model = setup(1);
    for (int o = 0; o < 60; o++) begin
      write_onu(model, o, 1, 0);
      for (int k = 0; k < 10; k++) begin
        write_service(model, 10 * o + k, o, TIER_NON_ASSURED, POLICY_CH0, 0, 0, 8, 8 << 8, 8 << 8);
      end
    end
    check("interval of the shadow tables", model.shadow_interval(), 2);
    model.commit_accepted();
    model.frame_tick(99);
    for (int q = 0; q < 600; q++) model.upstream_record(0, report(q, 99, 32'h0010_0000));
    model.host_write(CONTROL, 1);
    tick_range(model, 100, 103);
    check("service interval", model.service_interval, 2);
    check("cap of twice the burst size", model.bucket_cap(7), 16 << 8);

    // Frame 105 serves the odd queues with the allowance of two frames
    served_even = 0;
    served_odd  = 0;
    for (int q = 0; q < 600; q++) begin
      if (model.granted_dynamic(q) == 0) continue;
      if (q % 2 == 0) served_even++;
      else served_odd++;
    end
    check("even queues served in 105", served_even, 0);
    check("odd queues served in 105", served_odd, 300);
    check("queue 7 granted 16 in 105", model.granted_dynamic(7), 16);
    model.frame_tick(104);
    check("queue 8 granted 16 in 106", model.granted_dynamic(8), 16);
    check("queue 7 granted nothing in 106", model.granted_dynamic(7), 0);
  endtask

  // WINDOW_CAPACITY with a window over two frames: k = 1, J = 2, so the period must reach 3 and
  // each assured queue needs a maximum rate of 3 and a burst size of 5 frames of its assured rate.
  // Profile 0 has an overhead of 22 and the other profiles 2 until they are written. Five times the 7,860 assured words,
  // the overheads of the two assured queues (44), the fixed entry of 998 words with its overhead
  // and one largest overhead (1,042), the tail of MAX_SPAN (8,192) and the largest overhead (22)
  // fill the frame. Queue 2's fraction counts in its rates and not in the frame.
  task automatic case_window_capacity();
    elw_model model;
    window_words_t words;

    $display("case window capacity: the commit check on the shadow banks");
    model = setup(1);
    write_onu(model, 1, 1, 0);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 998);
    write_service(model, 1, 2, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 5000, 1000 << 8, 3000 << 8);
    write_service(model, 2, 2, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 34305, (6860 << 8) + 255,
                  5269245);
    model.host_write(DISCOVERY_WINDOW, 10000);
    model.host_write(DISCOVERY_LENGTH, 48600);
    check("discovery disabled", model.window_capacity_limit(), WINDOW_FITS);
    model.host_write(DISCOVERY, 32'h0000_0301);
    check("exact fit", model.window_capacity_limit(), WINDOW_FITS);
    model.window_words(0, 0, words);
    check("assured words", words.assured, 39300);
    check("overheads", words.overheads, 44);
    check("periodic words", words.periodic, 1042);
    check("edge words", words.edges, 8192);
    check("words of the frame", words.total, 48600);
    model.host_write(DISCOVERY, 32'h0000_0201);
    check("period 2", model.window_capacity_limit(), WINDOW_LIMIT_PERIOD);
    model.host_write(DISCOVERY, 32'h0000_0001);
    check("period 0 counts as 1", model.window_capacity_limit(), WINDOW_LIMIT_PERIOD);
    model.host_write(DISCOVERY, 32'h0000_0301);
    write_service(model, 1, 2, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 5000, 1000 << 8,
                  (3000 << 8) - 1);
    check("maximum rate one step short", model.window_capacity_limit(), WINDOW_LIMIT_MAX_RATE);
    write_service(model, 1, 2, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 4999, 1000 << 8, 3000 << 8);
    check("burst size one word short", model.window_capacity_limit(), WINDOW_LIMIT_BURST);
    write_service(model, 1, 2, TIER_NON_ASSURED, POLICY_CH0, 1, 0, 5000, 1000 << 8, 3000 << 8);

    // Grow each term of the words condition by one word
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 999);
    check("one periodic word over", model.window_capacity_limit(), WINDOW_LIMIT_CAPACITY);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 48000, 998);
    check("tail of 399 words", model.window_capacity_limit(), WINDOW_FITS);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 21, 998);
    check("footprint from word 0", model.window_capacity_limit(), WINDOW_FITS);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 20, 998);
    check("footprint from the frame before", model.window_capacity_limit(), WINDOW_LIMIT_CAPACITY);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 998);
    write_profile(model, 1, 8, 10, 3, 0, 0, 0);
    check("a largest overhead one word above profile 0", model.window_capacity_limit(),
          WINDOW_LIMIT_CAPACITY);

    // Move the assured queues to a profile one word lighter, then one word heavier
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 1000);
    write_profile(model, 1, 8, 10, 1, 0, 0, 0);
    write_onu(model, 2, 1, 1);
    check("assured overheads of 21 words", model.window_capacity_limit(), WINDOW_FITS);
    write_profile(model, 1, 8, 10, 2, 0, 0, 0);
    check("assured overheads of 22 words", model.window_capacity_limit(), WINDOW_LIMIT_CAPACITY);
    write_profile(model, 1, 0, 0, 0, 0, 0, 0);
    write_onu(model, 2, 1, 0);

    // Poll two queues of 16 words, paid by a shorter fixed entry
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, 0, 0, 1, 30000, 966);
    model.host_write(REPORT_POLL, {16'd16, 8'd0, 8'd2});
    check("two polls of 16 words", model.window_capacity_limit(), WINDOW_FITS);
    model.host_write(REPORT_POLL, {16'd17, 8'd0, 8'd2});
    check("two polls of 17 words", model.window_capacity_limit(), WINDOW_LIMIT_CAPACITY);
    model.host_write(REPORT_POLL, 0);
    write_service(model, 3, 2, TIER_BEST_EFFORT, POLICY_CH0, 1, 1, 1, 0, 1 << 8);
    check("a best-effort queue beside no poll", model.window_capacity_limit(), WINDOW_FITS);
    model.host_write(REPORT_POLL, {16'd3, 8'd0, 8'd2});
    check("three polls of 3 words with three overheads", model.window_capacity_limit(),
          WINDOW_FITS);
    model.host_write(REPORT_POLL, {16'd4, 8'd0, 8'd2});
    check("three polls of 4 words with three overheads", model.window_capacity_limit(),
          WINDOW_LIMIT_CAPACITY);
    model.host_write(REPORT_POLL, 0);
    model.host_write(DISCOVERY_LENGTH, 0);
    check("no window", model.window_capacity_limit(), WINDOW_FITS);

    // Directed windows alone judge no period, and one over three frames covers three services
    model.host_write(DISCOVERY, 32'h0000_0001);
    model.host_write(RANGING_WINDOW, {16'd40000, 16'd10000});
    check("directed window over two frames", model.window_capacity_limit(), WINDOW_FITS);
    model.host_write(RANGING_WINDOW, {16'd49200, 16'd48000});
    check("directed window to the last word of its second frame", model.window_capacity_limit(),
          WINDOW_FITS);
    model.host_write(RANGING_WINDOW, {16'd49201, 16'd48000});
    check("directed window over three frames", model.window_capacity_limit(),
          WINDOW_LIMIT_MAX_RATE);
    model.host_write(RANGING_WINDOW, 0);
    model.host_write(DISCOVERY, 32'h0000_0301);
    model.host_write(DISCOVERY_LENGTH, 48600);

    // Six frames of window at word 10,000 touch seven, past the reach of the window plans
    for (int q = 10; q < 610; q++) begin
      write_service(model, q, 3, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 8, 0, 0);
    end
    model.host_write(DISCOVERY_LENGTH, 291600);
    model.host_write(DISCOVERY, 32'h0000_1001);
    check("interval with 603 queues", model.shadow_interval(), 2);
    check("seven frames at k = 2", model.window_capacity_limit(), WINDOW_LIMIT_REACH);
    model.host_write(DISCOVERY_LENGTH, 281600);
    model.host_write(DISCOVERY_WINDOW, 10000);
    check("six frames at k = 2 reach the rate conditions", model.window_capacity_limit(),
          WINDOW_LIMIT_MAX_RATE);
  endtask

  // A directed window keeps four free frames after its last frame, and the window after it waits
  task automatic case_window_spacing();
    elw_model model;
    window_t window;
    int unsigned planned[$];

    $display("case window spacing: directed windows keep four free frames on each side");
    model = discovery_setup(32'h0000_0801, 10000, 10000);
    model.host_write(RANGING_WINDOW, {16'd40000, 16'd20000});
    model.host_write(RANGING, 32'h0000_0005);
    model.host_write(RANGING, 32'h0000_0006);
    model.commit_accepted();
    model.frame_tick(99);
    model.host_write(CONTROL, 1);
    tick_range(model, 100, 118);
    for (int unsigned f = 110; f < 140; f++) begin
      model.planned_window(0, f, window);
      if (window.valid) planned.push_back(f);
    end
    check("windows planned", planned.size(), 4);
    check("first discovery window", planned[0], 118);
    check("directed window after it", planned[1], 123);
    check("discovery window after the directed one", planned[2], 129);
    check("directed window after the second discovery window", planned[3], 134);
  endtask

  // Put ONUs 1 and 2 on channel 0 with profile 0
  function automatic elw_model wrap_setup();
    elw_model model;
    model = setup(1);
    write_onu(model, 1, 1, 0);
    write_onu(model, 2, 1, 0);
    return model;
  endfunction

  // Write a head entry of ONU 1 at index 0 and a tail entry of ONU 2 at index 1, then check them
  function automatic void check_wrap(elw_model model, string name, int head_offset, int head_log2,
                                     int head_phase, int tail_offset, int tail_log2, int tail_phase,
                                     commit_status_e expected);
    write_periodic(model, 0, 0, PERIODIC_FIXED, 10, head_log2, head_phase, 1, head_offset, 100);
    write_periodic(model, 0, 1, PERIODIC_FIXED, 20, tail_log2, tail_phase, 2, tail_offset, 100);
    check(name, model.commit_check(100), expected);
  endfunction

  // PERIODIC_OVERLAP between consecutive frames, with profile 0 giving a head of 21 and a tail of 1
  task automatic case_periodic_wrap();
    elw_model model;

    $display("case periodic wrap: footprints across the frame start");
    model = wrap_setup();

    // Start the head footprint at word 48,590 of the previous frame
    check_wrap(model, "tail to 48,595 under the head", 11, 0, 0, 48494, 0, 0,
               COMMIT_PERIODIC_OVERLAP);
    check_wrap(model, "tail to 48,591, one word under", 11, 0, 0, 48490, 0, 0,
               COMMIT_PERIODIC_OVERLAP);
    check_wrap(model, "tail to 48,590, touching", 11, 0, 0, 48489, 0, 0, COMMIT_OK);

    // Count only pairs in consecutive frames
    check_wrap(model, "tail even, head odd", 11, 1, 1, 48494, 1, 0, COMMIT_PERIODIC_OVERLAP);
    check_wrap(model, "tail even, head even", 11, 1, 0, 48494, 1, 0, COMMIT_OK);
    check_wrap(model, "tail 3 mod 4, head even", 11, 1, 0, 48494, 2, 3, COMMIT_PERIODIC_OVERLAP);
    check_wrap(model, "tail 2 mod 4, head even", 11, 1, 0, 48494, 2, 2, COMMIT_OK);

    // Keep refusing a tail that runs past word 48,599
    check_wrap(model, "tail to 48,620 over a head from word 9", 30, 0, 0, 48519, 0, 0,
               COMMIT_PERIODIC_OVERLAP);
    check_wrap(model, "tail to 48,620 before a head from word 20", 41, 0, 0, 48519, 0, 0,
               COMMIT_OK);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    case_budget();
    case_assured();
    case_rounds();
    case_bonded();
    case_append();
    case_refund();
    case_fixed_credit();
    case_stale();
    case_equalization();
    case_fallback();
    case_lost();
    case_in_flight();
    case_restart();
    case_map_frame();
    case_waiting();
    case_lost_order();
    case_eqd_floor();
    case_host_filter();
    case_two_updates();
    case_commit_timing();
    case_eqd_events();
    case_fallback_window();
    case_discovery_restart();
    case_enable_toggle();
    case_frame_compare();
    case_host_bits();
    case_coop_checks();
    case_coop_booking();
    case_coop_trim();
    case_coop_lost();
    case_restart_sealed();
    case_slices();
    case_boundary();
    case_deferral();
    case_requeue();
    case_ranging_result();
    case_window_service();
    case_service_interval();
    case_window_capacity();
    case_window_spacing();
    case_periodic_wrap();
    $finish;
  end

  // Print the summary last, after the simulator's finish notice
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
