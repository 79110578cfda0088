// Service table commit checks

module elw_sla_check
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1,
    localparam int unsigned USED_W = $clog2(PERIODIC_ENTRIES) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, poll and margin fields are checked here
    input config_t        config_shadow_i,
    input onu_entry_t     onu_shadow_i    [    NUM_ONUS],
    input profile_entry_t profile_shadow_i[NUM_PROFILES],
    /* verilator lint_on UNUSEDSIGNAL */

    // Used periodic entries and frame reserve of each channel's shadow table
    input logic [   USED_W-1:0] periodic_used_i   [NUM_CHANNELS],
    input logic [RESERVE_W-1:0] periodic_reserve_i[NUM_CHANNELS],
    input logic [NUM_CHANNELS-1:0] periodic_done_i,

    // Check sequence from the mode sequencer
    input logic start_i,
    input logic clean_i,
    input logic entry_read_i,
    input logic fixed_read_i,
    input logic finish_i,

    // Shadow entry one cycle after each read
    /* verilator lint_off UNUSEDSIGNAL */
    // The weight and reserved fields take no part in the checks
    input service_entry_t entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input len_t           fixed_length_i,

    output logic                 done_o,
    output commit_status_e       status_o,
    output logic           [1:0] interval_log2_o,
    output logic                 idle_o,

    // Phase of each swept entry, one cycle after its read
    output logic       phase_write_o,
    output logic [2:0] phase_o
);

  `include "elw_assert.svh"

  localparam int unsigned PHASES = 8;
  localparam int unsigned MAX_ADVANCE = 7;
  // Counts and sums run over every service entry, and a count also meets the record room
  localparam int unsigned COUNT_LIMIT = (NUM_QUEUES > MAX_GRANTS) ? NUM_QUEUES : MAX_GRANTS;
  localparam int unsigned COUNT_W = $clog2(COUNT_LIMIT + 1);
  localparam int unsigned PHASE_SUM_W = RATE_INT_W + $clog2(NUM_QUEUES);
  localparam int unsigned EXTRA_W = LEN_W + 1;
  localparam int unsigned EXTRA_SUM_W = EXTRA_W + $clog2(NUM_QUEUES);
  localparam int unsigned PRODUCT_W = PHASE_SUM_W + 8;
  localparam int unsigned LOAD_W = PRODUCT_W + 1;
  localparam int unsigned RANGING_REACH_W = LEN_W + 1;
  localparam int unsigned MULTIPLE_W = RATE_W + 4;
  localparam int unsigned REACH_W = WINDOW_LEN_W + 1;
  localparam int unsigned SETTLE = 16;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // Results gathered over the sweep
  typedef struct packed {
    logic [NUM_ONUS-1:0] onu_seen;
    logic previous_valid;
    logic rate_failed;
    logic burst_failed;
    logic range_failed;
    logic [MAX_ADVANCE:1] refill_ok;
    logic [MAX_ADVANCE:1] hold_ok;
    logic [NUM_CHANNELS-1:0][PHASES-1:0][COUNT_W-1:0] served;
    logic [NUM_CHANNELS-1:0][PHASES-1:0][PHASE_SUM_W-1:0] assured;
    logic [NUM_CHANNELS-1:0][PHASES-1:0][EXTRA_SUM_W-1:0] extra;
  } tally_t;

  tally_t                                  tally_q;
  logic                                    c1_valid_q;
  logic                                    c2_valid_q;
  logic                                    c3_valid_q;
  logic                                    c4_valid_q;
  logic                                    fixed_check_q;
  logic                                    check_done_q;
  commit_status_e                          check_status_q;
  logic           [                   2:0] assured_rank_q;
  logic           [                   2:0] other_rank_q;
  logic                                    entry_ranked;
  logic                                    entry_assured;
  logic           [                   2:0] entry_phase;
  logic           [                   2:0] c2_phase_q;
  logic                                    c2_entry_valid_q;
  logic           [            CREDIT_W:0] c2_rate_sum_q;
  logic           [            RATE_W-1:0] c2_max_rate_q;
  logic                                    c2_burst_fail_q;
  logic                                    c2_range_fail_q;
  onu_t                                    previous_onu_q;
  logic                                    range_break;
  len_t                                    fixed_length_q;
  logic                                    c2_home_q;
  logic           [      NUM_CHANNELS-1:0] c2_allowed_q;
  logic                                    c2_assured_q;
  logic           [        RATE_INT_W-1:0] c2_assured_words_q;
  logic                                    c2_ranked_q;
  logic           [PROFILE_OVERHEAD_W-1:0] c2_overhead_q;
  logic                                    c3_extra_valid_q;
  logic                                    c3_home_q;
  logic           [                   2:0] c3_phase_q;
  logic           [           EXTRA_W-1:0] c3_extra_q;
  logic           [            RATE_W-1:0] c2_rate_q;
  logic signed    [            RATE_W+1:0] c2_refill_q;
  logic           [            RATE_W-1:0] c2_hold_q;
  logic                                    c3_assured_q;
  logic signed    [            RATE_W+1:0] c3_refill_q;
  logic           [            RATE_W-1:0] c3_hold_q;
  logic           [        MULTIPLE_W-1:0] c3_multiple_q      [        2:15];
  logic                                    c4_assured_q;
  logic           [         MAX_ADVANCE:1] c4_refill_ok_q;
  logic           [         MAX_ADVANCE:1] c4_hold_ok_q;
  logic           [        MULTIPLE_W-1:0] multiple           [        2:15];
  logic                                    window_failed_q;
  logic           [PROFILE_OVERHEAD_W-1:0] overhead_q         [NUM_PROFILES];
  logic           [PROFILE_OVERHEAD_W-1:0] overhead_largest;
  logic           [PROFILE_OVERHEAD_W-1:0] overhead_max_q;
  logic                                    poll_on_q;
  len_t                                    poll_words_q;

  // Number the assured queues upwards from phase 0 and the other served queues downwards from
  // phase 7, each in index order, so that every phase of every interval holds its share of both
  assign entry_ranked = entry_i.valid && (entry_i.tier != TIER_FRONTHAUL);
  assign entry_assured = entry_ranked && (entry_i.assured_rate != '0);
  assign entry_phase = entry_assured ? assured_rank_q : entry_ranked ? ~other_rank_q : '0;
  assign phase_write_o = c1_valid_q;
  assign phase_o = entry_phase;

  // An ONU already seen that follows a different ONU breaks its range
  assign range_break = entry_i.valid && tally_q.previous_valid && (entry_i.onu != previous_onu_q) &&
      tally_q.onu_seen[entry_i.onu];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
      fixed_check_q <= 1'b0;
      tally_q <= '0;
      assured_rank_q <= '0;
      other_rank_q <= '0;
      previous_onu_q <= '0;
      check_done_q <= 1'b1;
      check_status_q <= COMMIT_OK;
    end else begin
      c1_valid_q <= entry_read_i;
      fixed_check_q <= fixed_read_i;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      c4_valid_q <= c3_valid_q;

      // Start a check from a clean ONU map and empty sums
      if (clean_i) begin
        tally_q <= '0;
        tally_q.refill_ok <= '1;
        tally_q.hold_ok <= '1;
        assured_rank_q <= '0;
        other_rank_q <= '0;
      end

      // Track the ONU order of valid entries and the ranks of the next entries
      if (c1_valid_q && entry_assured) begin
        assured_rank_q <= assured_rank_q + 1'b1;
      end
      if (c1_valid_q && entry_ranked && !entry_assured) begin
        other_rank_q <= other_rank_q + 1'b1;
      end
      if (c1_valid_q && entry_i.valid) begin
        tally_q.onu_seen[entry_i.onu] <= 1'b1;
        previous_onu_q <= entry_i.onu;
        tally_q.previous_valid <= 1'b1;
      end

      // Fail a valid entry whose burst is shorter than a fixed entry of its queue
      if (fixed_check_q && entry_i.valid && (fixed_length_q > entry_i.burst_size)) begin
        tally_q.burst_failed <= 1'b1;
      end

      // Collect failures, phase counts and home channel sums of every entry
      if (c2_valid_q && c2_entry_valid_q) begin
        if (c2_rate_sum_q > (CREDIT_W + 1)'(c2_max_rate_q)) begin
          tally_q.rate_failed <= 1'b1;
        end
        if (c2_burst_fail_q) begin
          tally_q.burst_failed <= 1'b1;
        end
        if (c2_range_fail_q) begin
          tally_q.range_failed <= 1'b1;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (c2_allowed_q[c]) begin
            tally_q.served[c][c2_phase_q] <= tally_q.served[c][c2_phase_q] + 1'b1;
          end
          if ((c2_home_q == 1'(c)) && c2_assured_q) begin
            tally_q.assured[c][c2_phase_q] <= tally_q.assured[c][c2_phase_q] +
                PHASE_SUM_W'(c2_assured_words_q);
          end
        end
      end

      // Add the overheads and poll words that the pass can grant in each phase
      if (c3_valid_q && c3_extra_valid_q) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (c3_home_q == 1'(c)) begin
            tally_q.extra[c][c3_phase_q] <= tally_q.extra[c][c3_phase_q] + EXTRA_SUM_W'(c3_extra_q);
          end
        end
      end

      // Keep the advances that every assured queue can refill and hold
      if (c4_valid_q && c4_assured_q) begin
        tally_q.refill_ok <= tally_q.refill_ok & c4_refill_ok_q;
        tally_q.hold_ok   <= tally_q.hold_ok & c4_hold_ok_q;
      end

      // Report the first failing check in commit order
      if (start_i) begin
        check_done_q <= 1'b0;
      end else if (finish_i) begin
        check_done_q <= 1'b1;
        check_status_q <= tally_q.rate_failed ? COMMIT_SERVICE_RATE :
            tally_q.burst_failed ? COMMIT_SERVICE_BURST :
            tally_q.range_failed ? COMMIT_ONU_RANGE :
            window_failed_q ? COMMIT_WINDOW_CAPACITY : COMMIT_OK;
      end
    end
  end

  // Add the fixed and assured rates, and sort the entry into its channels
  always_ff @(posedge clk_i) begin
    c2_entry_valid_q <= entry_i.valid;
    c2_phase_q <= entry_phase;
    c2_rate_sum_q <= {1'b0, entry_i.fixed_rate, RATE_FRAC_W'(0)} +
        (CREDIT_W + 1)'(entry_i.assured_rate);
    c2_max_rate_q <= entry_i.max_rate;
    c2_burst_fail_q <= ({entry_i.burst_size, RATE_FRAC_W'(0)} < entry_i.max_rate);
    c2_range_fail_q <= range_break;
    fixed_length_q <= fixed_length_i;
    c2_home_q <= (NUM_CHANNELS > 1) &&
        (entry_i.policy == POLICY_CH1 || entry_i.policy == POLICY_BOTH_CH1);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      c2_allowed_q[c] <= (entry_i.tier != TIER_FRONTHAUL) && ((NUM_CHANNELS == 1) ||
          (c == 0 && entry_i.policy != POLICY_CH1) || (c == 1 && entry_i.policy != POLICY_CH0));
    end
    c2_assured_q <= (entry_i.tier != TIER_FRONTHAUL) && (entry_i.assured_rate != '0);
    c2_assured_words_q <= entry_i.assured_rate[RATE_W-1:RATE_FRAC_W];
    c2_ranked_q <= entry_ranked;
    c2_overhead_q <= overhead_q[onu_shadow_i[entry_i.onu].profile];
    c2_rate_q <= entry_i.assured_rate;
    c2_refill_q <= $signed(
        {2'b00, entry_i.max_rate}
    ) - $signed(
        (RATE_W + 2)'({entry_i.fixed_rate, RATE_FRAC_W'(0)})
    );
    c2_hold_q <= {entry_i.burst_size, RATE_FRAC_W'(0)};
  end

  // ---------------------------------------------------------------------------
  // Overheads and poll words of each granted queue
  // ---------------------------------------------------------------------------

  // Pick the largest ovh from the registered ones, a cycle after them, because the sums and the
  // compare of all four profiles do not fit one core cycle
  always_comb begin
    overhead_largest = '0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (overhead_q[p] > overhead_largest) begin
        overhead_largest = overhead_q[p];
      end
    end
  end

  // Work out ovh of each profile and the largest of them
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      overhead_q[p] <= burst_overhead(profile_shadow_i[p], config_shadow_i.drift_margin);
    end
    overhead_max_q <= overhead_largest;
    poll_on_q <= (config_shadow_i.report_interval != '0);
    poll_words_q <= config_shadow_i.report_grant_words;
  end

  // Charge an assured queue its overhead, and every queue of the phase the poll words and
  // overhead while polling is on
  always_ff @(posedge clk_i) begin
    c3_extra_valid_q <= c2_entry_valid_q && c2_ranked_q && (c2_assured_q || poll_on_q);
    c3_home_q <= c2_home_q;
    c3_phase_q <= c2_phase_q;
    c3_extra_q <= EXTRA_W'(c2_overhead_q) + (poll_on_q ? EXTRA_W'(poll_words_q) : '0);
  end

  // ---------------------------------------------------------------------------
  // Advance limits of each assured queue
  // ---------------------------------------------------------------------------

  // Form the odd multiples of the assured rate with one adder each, and the even ones by shifts
  always_comb begin
    for (int m = 2; m <= 15; m++) begin
      multiple[m] = '0;
    end
    multiple[2]  = MULTIPLE_W'(c2_rate_q) << 1;
    multiple[3]  = (MULTIPLE_W'(c2_rate_q) << 1) + MULTIPLE_W'(c2_rate_q);
    multiple[4]  = MULTIPLE_W'(c2_rate_q) << 2;
    multiple[5]  = (MULTIPLE_W'(c2_rate_q) << 2) + MULTIPLE_W'(c2_rate_q);
    multiple[7]  = (MULTIPLE_W'(c2_rate_q) << 3) - MULTIPLE_W'(c2_rate_q);
    multiple[8]  = MULTIPLE_W'(c2_rate_q) << 3;
    multiple[9]  = (MULTIPLE_W'(c2_rate_q) << 3) + MULTIPLE_W'(c2_rate_q);
    multiple[11] = (MULTIPLE_W'(c2_rate_q) << 3) + (MULTIPLE_W'(c2_rate_q) << 1);
    multiple[13] = (MULTIPLE_W'(c2_rate_q) << 3) + (MULTIPLE_W'(c2_rate_q) << 2);
    multiple[15] = (MULTIPLE_W'(c2_rate_q) << 4) - MULTIPLE_W'(c2_rate_q);
  end

  // The multiples 11 and 13 still lack one rate, which the compare stage adds
  always_ff @(posedge clk_i) begin
    c3_assured_q <= c2_valid_q && c2_entry_valid_q && c2_assured_q;
    c3_refill_q  <= c2_refill_q;
    c3_hold_q    <= c2_hold_q;
    for (int m = 2; m <= 15; m++) begin
      c3_multiple_q[m] <= multiple[m];
    end
    c3_multiple_q[6]  <= multiple[3] << 1;
    c3_multiple_q[10] <= multiple[5] << 1;
    c3_multiple_q[12] <= multiple[3] << 2;
    c3_multiple_q[14] <= multiple[7] << 1;
    c3_multiple_q[11] <= multiple[11] + MULTIPLE_W'(c2_rate_q);
    c3_multiple_q[13] <= multiple[13] + MULTIPLE_W'(c2_rate_q);
  end

  // Compare the credit refill with (J + 1) rates and the cap with (2J + 1) rates
  always_ff @(posedge clk_i) begin
    c4_assured_q <= c3_assured_q;
    for (int j = 1; j <= MAX_ADVANCE; j++) begin
      c4_refill_ok_q[j] <= !c3_refill_q[RATE_W+1] &&
          ((RATE_W + 4)'(unsigned'(c3_refill_q)) >= c3_multiple_q[j+1]);
      c4_hold_ok_q[j] <= (MULTIPLE_W'(c3_hold_q) >= c3_multiple_q[2*j+1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Service interval
  // ---------------------------------------------------------------------------

  logic [NUM_CHANNELS-1:0][3:0][COUNT_W-1:0] served4_q;
  logic [NUM_CHANNELS-1:0][1:0][COUNT_W-1:0] served2_q;
  logic [NUM_CHANNELS-1:0][COUNT_W:0] served1_q;
  logic [NUM_CHANNELS-1:0][COUNT_W:0] record_room_q;
  logic [NUM_CHANNELS-1:0][3:0] fits_q;
  logic [1:0] interval_log2_q;

  // Add up the phase counts of the longer intervals, one adder per stage
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < 4; p++) begin
        served4_q[c][p] <= tally_q.served[c][p] + tally_q.served[c][p+4];
      end
      for (int p = 0; p < 2; p++) begin
        served2_q[c][p] <= served4_q[c][p] + served4_q[c][p+2];
      end
      served1_q[c] <= (COUNT_W + 1)'(served2_q[c][0]) + (COUNT_W + 1)'(served2_q[c][1]);
      record_room_q[c] <= (COUNT_W + 1)'(MAX_GRANTS) - (COUNT_W + 1)'({periodic_used_i[c], 1'b0});
    end
  end

  // Test every interval on every channel, then take the shortest that fits
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fits_q[c][0] <= !record_room_q[c][COUNT_W] && (served1_q[c] <= record_room_q[c]);
      fits_q[c][1] <= !record_room_q[c][COUNT_W];
      fits_q[c][2] <= !record_room_q[c][COUNT_W];
      fits_q[c][3] <= 1'b1;
      for (int p = 0; p < 2; p++) begin
        if ((COUNT_W + 1)'(served2_q[c][p]) > record_room_q[c]) fits_q[c][1] <= 1'b0;
      end
      for (int p = 0; p < 4; p++) begin
        if ((COUNT_W + 1)'(served4_q[c][p]) > record_room_q[c]) fits_q[c][2] <= 1'b0;
      end
    end
  end

  logic [3:0] all_fit;

  always_comb begin
    all_fit = '1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      all_fit = all_fit & fits_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_log2_q <= '0;
    end else begin
      interval_log2_q <= all_fit[0] ? 2'd0 : all_fit[1] ? 2'd1 : all_fit[2] ? 2'd2 : 2'd3;
    end
  end

  // ---------------------------------------------------------------------------
  // Window capacity
  // ---------------------------------------------------------------------------

  logic [REACH_W-1:0] reach_q;
  logic [RANGING_REACH_W-1:0] ranging_reach_q;
  logic discovery_on_q;
  logic ranging_on_q;
  logic [2:0] touched_q;
  logic [2:0] ranging_touched_q;
  logic [2:0] widest_q;
  logic [3:0] advance_q;
  logic [7:0] period_q;
  logic reach_long_q;
  logic gap_short_q;
  logic span_long_q;
  logic queue_short_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][PHASE_SUM_W-1:0] assured4_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][PHASE_SUM_W-1:0] assured2_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][PHASE_SUM_W-1:0] chosen_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][EXTRA_SUM_W-1:0] extra4_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][EXTRA_SUM_W-1:0] extra2_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][EXTRA_SUM_W:0] extra_chosen_q;
  logic [NUM_CHANNELS-1:0][RESERVE_W:0] reserve_plus_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][LOAD_W-1:0] extra_total_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][PRODUCT_W-1:0] part_low_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][PRODUCT_W-1:0] part_high_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][PRODUCT_W-1:0] scaled_q;
  logic [NUM_CHANNELS-1:0][PHASES-1:0][LOAD_W-1:0] load_q;
  logic words_over_q;
  logic window_check_q;

  // Register the window settings, a period of 0 counting as 1
  always_ff @(posedge clk_i) begin
    reach_q <= REACH_W'(config_shadow_i.discovery_offset) +
        REACH_W'(config_shadow_i.discovery_length) - 1'b1;
    ranging_reach_q <= RANGING_REACH_W'(config_shadow_i.ranging_offset) +
        RANGING_REACH_W'(config_shadow_i.ranging_length) - 1'b1;
    period_q <= (config_shadow_i.discovery_period == '0) ? 8'd1 : config_shadow_i.discovery_period;
    discovery_on_q <= config_shadow_i.discovery_enable && (config_shadow_i.discovery_length != '0);
    ranging_on_q <= (config_shadow_i.ranging_length != '0);
    window_check_q <= discovery_on_q || ranging_on_q;
  end

  // Count the frames each kind of window touches, with compares in place of a divide
  always_ff @(posedge clk_i) begin
    touched_q <= discovery_on_q ? 3'd1 : 3'd0;
    for (int j = 1; j < 7; j++) begin
      if (discovery_on_q && (reach_q >= REACH_W'(j * WORDS_PER_FRAME))) touched_q <= 3'(j + 1);
    end
    ranging_touched_q <= ranging_on_q ? 3'd1 : 3'd0;
    for (int j = 1; j < 3; j++) begin
      if (ranging_on_q && (ranging_reach_q >= RANGING_REACH_W'(j * WORDS_PER_FRAME))) begin
        ranging_touched_q <= 3'(j + 1);
      end
    end
    widest_q <= (ranging_touched_q > touched_q) ? ranging_touched_q : touched_q;
  end

  // Services a window covers, and the reach and interval conditions
  always_ff @(posedge clk_i) begin
    reach_long_q <= touched_q > 3'(MAX_WINDOW_FRAMES);
    advance_q <= 4'((5'(widest_q) + (5'd1 << interval_log2_q) - 5'd1) >> interval_log2_q);
    gap_short_q <= discovery_on_q &&
        ({1'b0, period_q} < (9'(touched_q) + (9'd1 << interval_log2_q)));
    span_long_q <= ((8'(advance_q) + 8'd1) << interval_log2_q) > 8'd8;
    queue_short_q <= (advance_q > 4'(MAX_ADVANCE)) || ((advance_q != '0) &&
        (!tally_q.refill_ok[3'(advance_q)] || !tally_q.hold_ok[3'(advance_q)]));
  end

  // Sum the assured words, overheads and poll words of the phases of each interval
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        assured4_q[c][p] <= (p < 4) ? tally_q.assured[c][p] + tally_q.assured[c][p+4] : '0;
        assured2_q[c][p] <= (p < 2) ? assured4_q[c][p] + assured4_q[c][p+2] : '0;
        extra4_q[c][p]   <= (p < 4) ? tally_q.extra[c][p] + tally_q.extra[c][p+4] : '0;
        extra2_q[c][p]   <= (p < 2) ? extra4_q[c][p] + extra4_q[c][p+2] : '0;
        unique case (interval_log2_q)
          2'd0: begin
            chosen_q[c][p] <= (p == 0) ? assured2_q[c][0] + assured2_q[c][1] : '0;
            extra_chosen_q[c][p] <= (p == 0) ? {1'b0, extra2_q[c][0]} + {1'b0, extra2_q[c][1]} : '0;
          end
          2'd1: begin
            chosen_q[c][p] <= assured2_q[c][p];
            extra_chosen_q[c][p] <= {1'b0, extra2_q[c][p]};
          end
          2'd2: begin
            chosen_q[c][p] <= assured4_q[c][p];
            extra_chosen_q[c][p] <= {1'b0, extra4_q[c][p]};
          end
          default: begin
            chosen_q[c][p] <= tally_q.assured[c][p];
            extra_chosen_q[c][p] <= {1'b0, tally_q.extra[c][p]};
          end
        endcase
      end
    end
  end

  // Add O to each channel's frame reserve
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reserve_plus_q[c] <= (RESERVE_W + 1)'(periodic_reserve_i[c]) + (RESERVE_W + 1)'(overhead_max_q);
    end
  end

  // Scale each phase by k * (2J + 1) with shifts and two adder stages, and add the other spend
  // of the frame beside it
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        part_low_q[c][p] <= PRODUCT_W'(chosen_q[c][p]) +
            (advance_q[0] ? PRODUCT_W'(chosen_q[c][p]) << 1 : '0);
        part_high_q[c][p] <= (advance_q[1] ? PRODUCT_W'(chosen_q[c][p]) << 2 : '0) +
            (advance_q[2] ? PRODUCT_W'(chosen_q[c][p]) << 3 : '0);
        extra_total_q[c][p] <= LOAD_W'(extra_chosen_q[c][p]) + LOAD_W'(reserve_plus_q[c]);
        scaled_q[c][p] <= part_low_q[c][p] + part_high_q[c][p];
        load_q[c][p] <= LOAD_W'(scaled_q[c][p] << interval_log2_q) + extra_total_q[c][p];
      end
    end
  end

  // Compare the phases in use with the frame
  always_ff @(posedge clk_i) begin
    words_over_q <= 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        if ((p < (1 << interval_log2_q)) && (load_q[c][p] > LOAD_W'(WORDS_PER_FRAME))) begin
          words_over_q <= 1'b1;
        end
      end
    end
    window_failed_q <= window_check_q &&
        (reach_long_q || gap_short_q || span_long_q || queue_short_q || words_over_q);
  end

  // ---------------------------------------------------------------------------
  // Settling
  // ---------------------------------------------------------------------------

  logic [SETTLE_W-1:0] settle_q;
  logic [USED_W-1:0] used_seen_q[NUM_CHANNELS];
  logic [RESERVE_W-1:0] reserve_seen_q[NUM_CHANNELS];
  logic periodic_moved;

  // Treat a periodic check still running as a change, since its reserve is not final
  always_comb begin
    periodic_moved = !(&periodic_done_i);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (periodic_used_i[c] != used_seen_q[c]) periodic_moved = 1'b1;
      if (periodic_reserve_i[c] != reserve_seen_q[c]) periodic_moved = 1'b1;
    end
  end

  // Wait for the sums to pass every stage after the last change of an input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        used_seen_q[c] <= '0;
        reserve_seen_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        used_seen_q[c] <= periodic_used_i[c];
        reserve_seen_q[c] <= periodic_reserve_i[c];
      end
      if (clean_i || c1_valid_q || c2_valid_q || c3_valid_q || c4_valid_q || periodic_moved) begin
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Hand the interval of the last finished check to the swap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_log2_o <= '0;
    end else if (finish_i) begin
      interval_log2_o <= interval_log2_q;
    end
  end

  assign done_o = check_done_q;
  assign status_o = check_status_q;
  assign idle_o   = !c1_valid_q && !c2_valid_q && !c3_valid_q && !c4_valid_q && !fixed_check_q &&
      (settle_q == '0) && !periodic_moved;

  `ELW_ASSERT(reads_apart, clk_i, rst_ni, !(entry_read_i && fixed_read_i))
  `ELW_ASSERT(finish_when_idle, clk_i, rst_ni, finish_i |-> idle_o)
  `ELW_ASSERT(finish_after_periodic, clk_i, rst_ni, finish_i |-> (&periodic_done_i))
  `ELW_ASSERT_KNOWN(status_known, clk_i, rst_ni, {done_o, status_o, interval_log2_o})

endmodule
