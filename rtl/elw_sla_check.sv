// Service table commit checks

module elw_sla_check
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the discovery enable, period and length are checked here
    input config_t config_shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Check sequence from the mode sequencer
    input logic start_i,
    input logic clean_i,
    input logic entry_read_i,
    input logic fixed_read_i,
    input logic finish_i,

    // Shadow entry one cycle after each read
    /* verilator lint_off UNUSEDSIGNAL */
    // The tier, weight and reserved fields take no part in the checks
    input service_entry_t entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input len_t           fixed_length_i,

    output logic           done_o,
    output commit_status_e status_o,
    output logic           idle_o
);

  `include "elw_assert.svh"

  localparam int unsigned WINDOW_SUM_W = RATE_INT_W + 1 + QUEUE_W;
  localparam int unsigned WINDOW_SPAN = 8;
  localparam int unsigned WINDOW_WORDS = WINDOW_SPAN * WORDS_PER_FRAME;
  localparam int unsigned DISCOVERY_W = WINDOW_LEN_W + 4;

  // Results gathered over the sweep
  typedef struct packed {
    logic [NUM_ONUS-1:0] onu_seen;
    logic previous_valid;
    logic rate_failed;
    logic burst_failed;
    logic range_failed;
    logic [NUM_CHANNELS-1:0][WINDOW_SUM_W-1:0] window_sum;
  } tally_t;

  tally_t                           tally_q;
  logic                             c1_valid_q;
  logic                             c2_valid_q;
  logic                             fixed_check_q;
  logic                             check_done_q;
  commit_status_e                   check_status_q;
  logic                             c2_entry_valid_q;
  logic           [     CREDIT_W:0] c2_rate_sum_q;
  logic           [     RATE_W-1:0] c2_max_rate_q;
  logic                             c2_burst_fail_q;
  logic                             c2_range_fail_q;
  onu_t                             previous_onu_q;
  logic                             range_break;
  len_t                             fixed_length_q;
  logic                             c2_home_q;
  logic           [   RATE_INT_W:0] c2_window_words_q;
  logic           [DISCOVERY_W-1:0] discovery_words_q;
  logic signed    [ WINDOW_SUM_W:0] window_room_q;
  logic                             window_check_q;
  logic                             window_failed;
  logic           [DISCOVERY_W-1:0] discovery_words;

  // An ONU already seen that follows a different ONU breaks its range
  assign range_break = entry_i.valid && tally_q.previous_valid && (entry_i.onu != previous_onu_q) &&
      tally_q.onu_seen[entry_i.onu];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      fixed_check_q <= 1'b0;
      tally_q <= '0;
      previous_onu_q <= '0;
      check_done_q <= 1'b1;
      check_status_q <= COMMIT_OK;
    end else begin
      c1_valid_q <= entry_read_i;
      fixed_check_q <= fixed_read_i;
      c2_valid_q <= c1_valid_q;

      // Start a check from a clean ONU map and empty sums
      if (clean_i) begin
        tally_q <= '0;
      end

      // Track the ONU order of valid entries
      if (c1_valid_q && entry_i.valid) begin
        tally_q.onu_seen[entry_i.onu] <= 1'b1;
        previous_onu_q <= entry_i.onu;
        tally_q.previous_valid <= 1'b1;
      end

      // Fail a valid entry whose burst is shorter than a fixed entry of its queue
      if (fixed_check_q && entry_i.valid && (fixed_length_q > entry_i.burst_size)) begin
        tally_q.burst_failed <= 1'b1;
      end

      // Collect failures and home channel sums of every entry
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
          if (c2_home_q == 1'(c)) begin
            tally_q.window_sum[c] <= tally_q.window_sum[c] + WINDOW_SUM_W'(c2_window_words_q);
          end
        end
      end

      // Report the first failing check in commit order
      if (start_i) begin
        check_done_q <= 1'b0;
      end else if (finish_i) begin
        check_done_q <= 1'b1;
        check_status_q <= tally_q.rate_failed ? COMMIT_SERVICE_RATE :
            tally_q.burst_failed ? COMMIT_SERVICE_BURST :
            tally_q.range_failed ? COMMIT_ONU_RANGE :
            window_failed ? COMMIT_WINDOW_CAPACITY : COMMIT_OK;
      end
    end
  end

  // Add the fixed and assured rates
  always_ff @(posedge clk_i) begin
    c2_entry_valid_q <= entry_i.valid;
    c2_rate_sum_q <= {1'b0, entry_i.fixed_rate, RATE_FRAC_W'(0)} +
        (CREDIT_W + 1)'(entry_i.assured_rate);
    c2_max_rate_q <= entry_i.max_rate;
    c2_burst_fail_q <= ({entry_i.burst_size, RATE_FRAC_W'(0)} < entry_i.max_rate);
    c2_range_fail_q <= range_break;
    fixed_length_q <= fixed_length_i;
    c2_home_q <= (NUM_CHANNELS > 1) &&
        (entry_i.policy == POLICY_CH1 || entry_i.policy == POLICY_BOTH_CH1);
    c2_window_words_q <= (RATE_INT_W + 1)'(entry_i.fixed_rate) +
        (RATE_INT_W + 1)'(entry_i.assured_rate[RATE_W-1:RATE_FRAC_W]);
  end

  // ---------------------------------------------------------------------------
  // Window capacity
  // ---------------------------------------------------------------------------

  // Count the discovery words that an 8-frame span can hold
  always_comb begin
    logic [DISCOVERY_W-1:0] length;
    length = DISCOVERY_W'(config_shadow_i.discovery_length);
    if (config_shadow_i.discovery_period <= 8'd1) begin
      discovery_words = (length << 3) + length;
    end else if (config_shadow_i.discovery_period == 8'd2) begin
      discovery_words = (length << 2) + length;
    end else if (config_shadow_i.discovery_period == 8'd3) begin
      discovery_words = length << 2;
    end else if (config_shadow_i.discovery_period < 8'd8) begin
      discovery_words = (length << 1) + length;
    end else begin
      discovery_words = length << 1;
    end
  end

  // Leave the room for the assured words of eight frames, which may be negative
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_check_q <= 1'b0;
      discovery_words_q <= '0;
      window_room_q <= '0;
    end else begin
      window_check_q <= config_shadow_i.discovery_enable;
      discovery_words_q <= discovery_words;
      window_room_q <= $signed(
          (WINDOW_SUM_W + 1)'(WINDOW_WORDS)
      ) - $signed(
          (WINDOW_SUM_W + 1)'(discovery_words_q)
      );
    end
  end

  always_comb begin
    window_failed = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (window_check_q && ($signed(
              {1'b0, tally_q.window_sum[c], 3'b000}
          ) > $signed(
              (WINDOW_SUM_W + 4)'(window_room_q)
          ))) begin
        window_failed = 1'b1;
      end
    end
  end

  assign done_o   = check_done_q;
  assign status_o = check_status_q;
  assign idle_o   = !c1_valid_q && !c2_valid_q && !fixed_check_q;

  `ELW_ASSERT(reads_apart, clk_i, rst_ni, !(entry_read_i && fixed_read_i))
  `ELW_ASSERT(finish_when_idle, clk_i, rst_ni, finish_i |-> idle_o)
  `ELW_ASSERT_KNOWN(status_known, clk_i, rst_ni, {done_o, status_o})

endmodule
