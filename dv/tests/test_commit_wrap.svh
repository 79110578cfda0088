// Periodic overlap across the frame start

localparam int unsigned WRAP_HEAD_QUEUE = 6;
localparam int unsigned WRAP_HEAD_ONU = 3;
localparam int unsigned WRAP_TAIL_QUEUE = 0;
localparam int unsigned WRAP_TAIL_ONU = 0;
localparam int unsigned WRAP_LENGTH = 100;
localparam int unsigned WRAP_HEAD_LEAD = 20;
localparam int unsigned WRAP_OVERLAP_STOP = 48_590;
localparam int unsigned WRAP_CLEAR_STOP = 48_575;

typedef struct {
  string name;
  int unsigned tail_stop;
  int unsigned tail_period_log2;
  int unsigned tail_phase;
  int unsigned head_period_log2;
  int unsigned head_phase;
  commit_status_e expected;
} wrap_case_t;

// Four ONUs with an assured and a best-effort queue each, the head and tail queues with fixed words
task automatic commit_wrap_population();
  int unsigned fixed_words;
  setup_profiles();
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  for (int o = 0; o < 4; o++) begin
    fixed_words = (2 * o == WRAP_HEAD_QUEUE || 2 * o == WRAP_TAIL_QUEUE) ? WRAP_LENGTH : 0;
    add_random_onu(o, o % 4, channels_of(o));
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels_of(o), 2 * o), 16, fixed_words, 1200,
              100, 600, 3000);
    add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels_of(o), 2 * o + 1), 4, 0, 1200, 0,
              800, 3000);
  end
endtask

// Offset of the head entry, whose footprint starts WRAP_HEAD_LEAD words before word 0
function automatic int unsigned commit_wrap_head_offset();
  return env.tables.footprint_head(WRAP_HEAD_ONU % 4) - WRAP_HEAD_LEAD;
endfunction

// Offset of the tail entry, whose footprint ends at the given stop word
function automatic int unsigned commit_wrap_tail_offset(int unsigned stop);
  return stop - env.tables.drift_margin - WRAP_LENGTH;
endfunction

// True when a periodic entry of the given period and phase occurs in a frame
function automatic bit commit_wrap_occurs(longint unsigned frame, int unsigned period_log2,
                                          int unsigned phase);
  longint unsigned mask;
  mask = (longint'(1) << period_log2) - 1;
  return (frame & mask) == (longint'(phase) & mask);
endfunction

// Write the head entry at index 0 and the tail entry at index 1, and request a commit
task automatic commit_wrap_request(wrap_case_t wrap);
  int unsigned head_offset;
  int unsigned tail_offset;
  head_offset = commit_wrap_head_offset();
  tail_offset = commit_wrap_tail_offset(wrap.tail_stop);
  info($sformatf(
       "commit_wrap: %s, head at word %0d phase %0d of %0d, tail at word %0d phase %0d of %0d",
       wrap.name,
       head_offset,
       wrap.head_phase,
       1 << wrap.head_period_log2,
       tail_offset,
       wrap.tail_phase,
       1 << wrap.tail_period_log2
       ));
  add_periodic(0, 0, PERIODIC_FIXED, WRAP_HEAD_QUEUE, WRAP_HEAD_ONU, head_offset, WRAP_LENGTH,
               wrap.head_period_log2, wrap.head_phase);
  add_periodic(0, 1, PERIODIC_FIXED, WRAP_TAIL_QUEUE, WRAP_TAIL_ONU, tail_offset, WRAP_LENGTH,
               wrap.tail_period_log2, wrap.tail_phase);
  commit(wrap.expected, wrap.expected == COMMIT_OK);
endtask

// Check the head and tail grants of the settled maps from E on against their periods and phases
task automatic commit_wrap_expect_grants(wrap_case_t wrap, longint unsigned effective);
  int unsigned head_offset;
  int unsigned tail_offset;
  int unsigned heads;
  int unsigned tails;
  longint unsigned last;
  head_offset = commit_wrap_head_offset();
  tail_offset = commit_wrap_tail_offset(wrap.tail_stop);
  last = latest_settled();
  check(last >= effective + 4, $sformatf("maps settled up to frame %0d, E is %0d", last, effective
        ));
  for (longint unsigned f = effective; f <= last; f++) begin
    heads = commit_grants_at(0, f, WRAP_HEAD_QUEUE, head_offset);
    tails = commit_grants_at(0, f, WRAP_TAIL_QUEUE, tail_offset);
    check(heads == commit_wrap_occurs(f, wrap.head_period_log2, wrap.head_phase), $sformatf(
          "%s: %0d head grants in frame %0d", wrap.name, heads, f));
    check(tails == commit_wrap_occurs(f, wrap.tail_period_log2, wrap.tail_phase), $sformatf(
          "%s: %0d tail grants in frame %0d", wrap.name, tails, f));
  end
endtask

// Refuse a head footprint that reaches back over a tail ending before word 48,600 of the previous
// frame, take it a few words apart, and count only entries that occur in consecutive frames
task automatic test_commit_wrap();
  wrap_case_t cases[$];
  longint unsigned effective;
  int unsigned refusals;
  int unsigned refusals_seen;
  int unsigned refusals_any;
  int unsigned head_first;
  bit [7:0] types[$];
  bit [15:0] ids[$];

  cases.push_back('{"overlap every frame", WRAP_OVERLAP_STOP, 0, 0, 0, 0, COMMIT_PERIODIC_OVERLAP});
  cases.push_back('{"clear every frame", WRAP_CLEAR_STOP, 0, 0, 0, 0, COMMIT_OK});
  cases.push_back('{"tail even, head odd", WRAP_OVERLAP_STOP, 1, 0, 1, 1, COMMIT_PERIODIC_OVERLAP});
  cases.push_back('{"tail 1 mod 4, head even", WRAP_OVERLAP_STOP, 2, 1, 1, 0,
                  COMMIT_PERIODIC_OVERLAP});
  cases.push_back('{"tail even, head even", WRAP_OVERLAP_STOP, 1, 0, 1, 0, COMMIT_OK});
  cases.push_back('{"tail 2 mod 4, head even", WRAP_OVERLAP_STOP, 2, 2, 1, 0, COMMIT_OK});

  commit_wrap_population();
  start_building();
  wait_ticks(3);
  drain_events(types, ids);

  // Check that the geometry is the one the cases need
  head_first = WORDS_PER_FRAME + commit_wrap_head_offset() -
      env.tables.footprint_head(WRAP_HEAD_ONU % 4);
  info($sformatf(
       "commit_wrap: head footprint from word %0d of the previous frame, tails stop at %0d and %0d",
       head_first,
       WRAP_OVERLAP_STOP,
       WRAP_CLEAR_STOP
       ));
  check(
      WRAP_CLEAR_STOP < head_first && head_first < WRAP_OVERLAP_STOP &&
            WRAP_OVERLAP_STOP <= WORDS_PER_FRAME,
      "tails end before word 48,600 around the head");

  refusals = 0;
  refusals_seen = 0;
  refusals_any = 0;
  foreach (cases[i]) begin
    commit_wrap_request(cases[i]);
    drain_events(types, ids);
    refusals_seen += count_events(types, ids, EVT_COMMIT_REFUSED, COMMIT_PERIODIC_OVERLAP);
    refusals_any += count_events(types, ids, EVT_COMMIT_REFUSED);
    if (cases[i].expected != COMMIT_OK) begin
      refusals++;
      continue;
    end

    // Run until the framer has taken the map of E + 1. The receiver keeps the spans of the
    // last three maps taken, so those of E are still there then.
    effective = model.commit_frame();
    for (int f = 0; f < 3 * COMMIT_AHEAD && commit_arrivals(0, effective + 1) == 0; f++) begin
      wait_ticks(1);
    end
    check(commit_arrivals(0, effective) > 0 && commit_arrivals(0, effective + 1) > 0, $sformatf(
          "%s: %0d arrivals of frame %0d and %0d of frame %0d checked for overlap",
          cases[i].name,
          commit_arrivals(
              0, effective
          ),
          effective,
          commit_arrivals(
              0, effective + 1
          ),
          effective + 1
          ));

    // Run until the maps of E to E + 4 have settled, which covers every phase of the cases
    for (int f = 0; f < env.tables.map_lead + 4 && latest_settled() < effective + 4; f++) begin
      wait_ticks(1);
    end
    commit_wrap_expect_grants(cases[i], effective);
  end

  // Check the refusal events against the count and the model
  drain_events(types, ids);
  refusals_seen += count_events(types, ids, EVT_COMMIT_REFUSED, COMMIT_PERIODIC_OVERLAP);
  check(refusals_seen == refusals, $sformatf(
        "EVT_COMMIT_REFUSED with PERIODIC_OVERLAP raised %0d times, %0d refusals",
        refusals_seen,
        refusals
        ));
  check(model.event_count(EVT_COMMIT_REFUSED, COMMIT_PERIODIC_OVERLAP) == refusals, $sformatf(
        "model raised EVT_COMMIT_REFUSED with PERIODIC_OVERLAP %0d times",
        model.event_count(
            EVT_COMMIT_REFUSED, COMMIT_PERIODIC_OVERLAP
        )
        ));
  refusals_any += count_events(types, ids, EVT_COMMIT_REFUSED);
  check(refusals_any == refusals, $sformatf("%0d commit refusals of any status", refusals_any));
  expect_strobes();
endtask
