// Allocator reference model

package tb_dba_pkg;
  import elw_pkg::*;

  localparam int WORDS_MAX = (1 << (LEN_W + 1)) - 1;
  localparam int DEFICIT_MAX = (1 << DEFICIT_W) - 1;
  localparam int DELTA_MAX = (1 << (LEN_W + 1)) - 1;
  localparam int CAP_WORDS_MAX = (1 << BURST_W) - 1;

  // Token bucket in words with an 8-bit fraction
  typedef struct {
    int credit;
    int fixed_credit;
    int allowance;
  } word_bucket_t;

  typedef struct {
    int general;
    int assured;
    int fixed;
    int refund;
  } debit_t;

  typedef struct {
    int queue;
    bit granted;
    int words;
    int frame;
  } inflight_t;

  typedef struct {
    int queue;
    int credit;
  } mirror_t;

  typedef struct {
    int queue;
    int words;
  } preload_t;

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Cap of the general credit and the allowance, k times the burst size within the bucket width
  function automatic int interval_cap(service_entry_t e, int interval_log2);
    return min2(int'(e.burst_size) << interval_log2, CAP_WORDS_MAX) * 256;
  endfunction

  // Refill a valid entry's bucket, each part capped
  function automatic void bucket_refill(ref word_bucket_t b, input service_entry_t e,
                                        input int interval_log2);
    int cap;
    cap = int'(e.burst_size) * 256;
    b.credit = min2(b.credit + int'(e.max_rate) - int'(e.fixed_rate) * 256,
                    interval_cap(e, interval_log2));
    b.fixed_credit = min2(b.fixed_credit + int'(e.fixed_rate) * 256, cap);
    b.allowance = min2(b.allowance + int'(e.assured_rate), interval_cap(e, interval_log2));
  endfunction

  // Apply the one debit of the final sweep
  function automatic void bucket_debit(ref word_bucket_t b, input service_entry_t e,
                                       input debit_t d, input int interval_log2);
    int cap;
    cap = interval_cap(e, interval_log2);
    b.credit = min2(max2(b.credit - d.general * 256 + d.refund * 256, 0), cap);
    b.allowance = min2(max2(b.allowance - d.assured * 256 + d.refund * 256, 0), cap);
    b.fixed_credit = max2(b.fixed_credit - d.fixed * 256, 0);
  endfunction

  function automatic void bucket_reset(ref word_bucket_t b, input service_entry_t e);
    b.credit = 0;
    b.allowance = 0;
    b.fixed_credit = int'(e.burst_size) * 256;
  endfunction

  // The allocator as the specification describes it
  class dba_model;
    int num_queues;
    int num_channels;

    // State kept across builds
    int deficit[];
    int last_frame[];
    bit never[];
    int assured_start;
    int round_start[2];
    bit planned[2][frame_t];
    bit have_build;
    frame_t last_build;

    // Inputs of the build
    frame_t frame;
    config_t cfg;
    onu_entry_t onu[NUM_ONUS];
    profile_entry_t profile[NUM_PROFILES];
    service_entry_t entry[];
    word_bucket_t bucket[];
    int demand[];
    bit blocked[2][NUM_ONUS];
    bit held[2][NUM_ONUS];
    int held_served;
    int capacity[2];
    int slots[2];
    bit quiet[2];
    int interval_log2;

    // State of the build
    bit opened[2][NUM_ONUS];
    int dynamic[2][];
    int fixed_words[];
    int remaining_demand[];
    int remaining_credit[];
    int assured_words[];
    bit fronthaul[];
    int advance[2];

    // Expected outputs
    int rounds_run[2];
    int refill_order[$];
    int query_order[$];
    debit_t debit[];
    inflight_t inflight[$];
    mirror_t mirror[$];
    sweep_grant_t beats[2][$];

    function new(int queues, int channels);
      num_queues = queues;
      num_channels = channels;
      deficit = new[queues];
      last_frame = new[queues];
      never = new[queues];
      entry = new[queues];
      bucket = new[queues];
      demand = new[queues];
      fixed_words = new[queues];
      remaining_demand = new[queues];
      remaining_credit = new[queues];
      assured_words = new[queues];
      fronthaul = new[queues];
      debit = new[queues];
      for (int c = 0; c < 2; c++) begin
        dynamic[c] = new[queues];
      end
      reset();
    endfunction

    // Start from reset values, which a timeline restart also gives
    function void reset();
      restart();
    endfunction

    function void forget_plans();
      planned[0].delete();
      planned[1].delete();
      have_build = 1'b0;
    endfunction

    // Start a new timeline with the deficits, last grant frames, start pointers and planned
    // windows of the restart rule. The bucket neighbour resets the buckets.
    function void restart();
      foreach (never[q]) begin
        deficit[q] = 0;
        last_frame[q] = 0;
        never[q] = 1'b1;
      end
      assured_start  = 0;
      round_start[0] = 0;
      round_start[1] = 0;
      forget_plans();
    endfunction

    // Note a planned slice of a later frame
    function void plan(int c, frame_t f);
      planned[c][f] = 1'b1;
    endfunction

    // Count the quiet frames T + k, T + 2k and on, up to 8 / k - 1, in frames
    function int advance_frames(int c);
      int k;
      int count;
      k = 1 << interval_log2;
      count = 0;
      for (int j = 1; j < 8 / k; j++) begin
        if (!planned[c].exists(frame + frame_t'(j * k))) break;
        count = j * k;
      end
      return count;
    endfunction

    // Home channel of a queue, channel 0 for every policy in the single build
    function int home_of(int q);
      if (num_channels == 1) begin
        return 0;
      end
      return (entry[q].policy == POLICY_CH1 || entry[q].policy == POLICY_BOTH_CH1) ? 1 : 0;
    endfunction

    function int overhead_of(onu_t o);
      profile_entry_t p;
      p = profile[onu[o].profile];
      return 2 * int'(cfg.drift_margin) + int'(p.guard) + int'(p.preamble) + int'(p.delimiter);
    endfunction

    function bit allows(int q, int c);
      service_entry_t e;
      e = entry[q];
      if (num_channels == 1) begin
        return c == 0;
      end
      case (e.policy)
        POLICY_CH0: return c == 0;
        POLICY_CH1: return c == 1;
        default: return 1'b1;
      endcase
    endfunction

    function bit eligible(int q, int c);
      service_entry_t e;
      e = entry[q];
      return e.valid && onu[e.onu].active && onu[e.onu].channels[c] && !blocked[c][e.onu] && allows(
          q, c
      );
    endfunction

    function bit eligible_any(int q);
      for (int c = 0; c < num_channels; c++) begin
        if (eligible(q, c)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Grant on the home channel first and the rest on the other
    function int grant(int q, int want);
      int   order [$];
      int   left;
      int   total;
      onu_t o;
      if (want == 0) begin
        return 0;
      end
      o = entry[q].onu;
      if (num_channels == 1) begin
        order = '{0};
      end else begin
        case (entry[q].policy)
          POLICY_CH0: order = '{0};
          POLICY_CH1: order = '{1};
          POLICY_BOTH_CH0: order = '{0, 1};
          default: order = '{1, 0};
        endcase
      end
      left  = want;
      total = 0;
      foreach (order[k]) begin
        int c;
        int overhead;
        int cost;
        int x;
        c = order[k];
        if (left == 0 || !eligible(q, c)) begin
          continue;
        end
        overhead = opened[c][o] ? 0 : overhead_of(o);
        cost = (dynamic[c][q] > 0) ? 0 : 1;
        if (slots[c] < cost || capacity[c] <= overhead) begin
          continue;
        end
        x = min2(left, capacity[c] - overhead);
        capacity[c] -= x + overhead;
        slots[c] -= cost;
        dynamic[c][q] += x;
        opened[c][o] = 1'b1;
        left -= x;
        total += x;
      end
      return total;
    endfunction

    // Refill and assured pass, then the rounds of both tiers
    function void run_passes(preload_t preloads[2][$]);
      int shortfall_queue;
      int limit;

      foreach (fixed_words[q]) begin
        fixed_words[q] = 0;
        dynamic[0][q]  = 0;
        dynamic[1][q]  = 0;
      end
      for (int c = 0; c < num_channels; c++) begin
        foreach (preloads[c][k]) begin
          int q;
          q = preloads[c][k].queue;
          fixed_words[q] = min2(fixed_words[q] + preloads[c][k].words, WORDS_MAX);
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int o = 0; o < NUM_ONUS; o++) begin
          opened[c][o] = 1'b0;
        end
      end
      refill_order.delete();

      // Follow the frame count, and forget the plans when it starts again
      if (!have_build || frame != last_build + 1'b1) begin
        planned[0].delete();
        planned[1].delete();
      end
      have_build = 1'b1;
      last_build = frame;
      for (int c = 0; c < 2; c++) begin
        advance[c] = advance_frames(c);
      end

      shortfall_queue = -1;
      for (int i = 0; i < num_queues; i++) begin
        int q;
        int credit;
        int allowance;
        int dynamic_demand;
        int request;
        int granted;
        int step;
        bit served;
        service_entry_t e;
        q = (assured_start + i) % num_queues;
        e = entry[q];
        refill_order.push_back(q);
        credit = 0;
        allowance = 0;
        if (e.valid) begin
          bucket_refill(bucket[q], e, interval_log2);
          credit = bucket[q].credit >> 8;
          allowance = bucket[q].allowance >> 8;
        end
        fronthaul[q] = e.valid && e.tier == TIER_FRONTHAUL;
        served = e.valid && e.tier != TIER_FRONTHAUL &&
            ((int'(frame[2:0]) ^ q) & ((1 << interval_log2) - 1)) == 0 && !quiet[home_of(q)];
        dynamic_demand = max2(demand[q] - fixed_words[q], 0);

        // Serve the frame that an assured hold blocks in advance, as a quiet frame
        step = advance[home_of(q)];
        if (step == 0 && interval_log2 != 3 && (held[0][e.onu] || held[1][e.onu])) begin
          step = 1 << interval_log2;
          if (served) held_served++;
        end
        request = min2(dynamic_demand,
                       min2(allowance + ((step * int'(e.assured_rate)) >> 8), CAP_WORDS_MAX));
        if (served && cfg.report_interval != 0 &&
            (never[q] || (frame - frame_t'(last_frame[q])) >= frame_t'(cfg.report_interval))) begin
          request = max2(request, int'(cfg.report_grant_words));
        end
        request = min2(request, credit);
        if (!served) begin
          request = 0;
        end
        granted = grant(q, request);
        assured_words[q] = min2(granted, allowance);
        remaining_demand[q] = max2(dynamic_demand - granted, 0);
        remaining_credit[q] = credit - granted;
        if (request > 0 && eligible_any(q) && granted < request && shortfall_queue < 0) begin
          shortfall_queue = q;
        end
      end
      if (shortfall_queue >= 0) begin
        assured_start = shortfall_queue;
      end

      limit = (cfg.round_limit == 0) ? 1 : min2(int'(cfg.round_limit), MAX_ROUNDS);
      for (int t = 0; t < 2; t++) begin
        tier_e tier;
        bit tier_granted;
        int last_granted;
        tier = (t == 0) ? TIER_NON_ASSURED : TIER_BEST_EFFORT;
        tier_granted = 1'b0;
        last_granted = 0;
        rounds_run[t] = 0;
        for (int round = 1; round <= limit; round++) begin
          bit round_granted;
          round_granted = 1'b0;
          rounds_run[t]++;
          for (int i = 0; i < num_queues; i++) begin
            int q;
            int want;
            int granted;
            q = (round_start[t] + i) % num_queues;
            if (!entry[q].valid || entry[q].tier != tier) begin
              continue;
            end
            if (remaining_demand[q] == 0) begin
              deficit[q] = 0;
            end else if (eligible_any(q) && remaining_credit[q] > 0) begin
              deficit[q] =
                  min2(deficit[q] + int'(entry[q].weight) * int'(cfg.quantum), DEFICIT_MAX);
              want = min2(deficit[q], min2(remaining_demand[q], remaining_credit[q]));
              granted = grant(q, want);
              deficit[q] -= granted;
              remaining_demand[q] -= granted;
              remaining_credit[q] -= granted;
              if (granted > 0) begin
                round_granted = 1'b1;
                tier_granted  = 1'b1;
                last_granted  = q;
              end
            end
          end
          if (!round_granted) begin
            break;
          end
        end
        if (tier_granted) begin
          round_start[t] = (last_granted + 1) % num_queues;
        end
      end
    endfunction

    // Final sweep with the refunds and sealed words known when it starts
    function void run_sweep(int refunds[], int sealed[]);
      query_order.delete();
      inflight.delete();
      mirror.delete();
      beats[0].delete();
      beats[1].delete();
      for (int q = 0; q < num_queues; q++) begin
        int total;
        int fronthaul_words;
        int gross;
        debit_t d;
        total = dynamic[0][q] + dynamic[1][q];
        fronthaul_words = 0;
        if (fronthaul[q]) begin
          query_order.push_back(q);
          fronthaul_words = sealed[q];
        end
        d.general = min2(total + fronthaul_words, WORDS_MAX);
        d.assured = assured_words[q];
        d.fixed   = fixed_words[q];
        d.refund  = refunds[q];
        debit[q]  = d;
        bucket_debit(bucket[q], entry[q], d, interval_log2);
        mirror.push_back('{queue: q, credit: bucket[q].credit >> 8});
        gross = total + fixed_words[q] + fronthaul_words;
        if (gross > 0 || refunds[q] > 0) begin
          inflight.push_back('{queue: q, granted: gross > 0,
                             words: min2(gross - refunds[q], DELTA_MAX),
                             frame: int'(frame[RFRAME_W-1:0])});
        end
        if (gross > 0) begin
          last_frame[q] = int'(frame);
          never[q] = 1'b0;
        end
        for (int c = 0; c < num_channels; c++) begin
          if (dynamic[c][q] > 0) begin
            sweep_grant_t b;
            b.channel = 1'(c);
            b.queue = queue_t'(q);
            b.onu = entry[q].onu;
            b.words = len_t'(dynamic[c][q]);
            b.last = 1'b0;
            beats[c].push_back(b);
          end
        end
      end
      for (int c = 0; c < num_channels; c++) begin
        sweep_grant_t b;
        b = '0;
        b.channel = 1'(c);
        b.last = 1'b1;
        beats[c].push_back(b);
      end
    endfunction
  endclass

endpackage
