// Allocator capacity and slot accounting

module elw_dba_grant
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned OVERHEAD_W   = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                               abort_i,
    input logic                               clear_i,
    input logic                               sum_load_i,
    input logic            [NUM_CHANNELS-1:0] budget_valid_i,
    input channel_budget_t                    budget_i      [NUM_CHANNELS],

    // Grant request
    input logic                    request_valid_i,
    input onu_t                    request_onu_i,
    input len_t                    request_want_i,
    input logic [  OVERHEAD_W-1:0] request_overhead_i,
    input logic [NUM_CHANNELS-1:0] request_allowed_i,
    input logic                    request_home_i,
    input logic [NUM_CHANNELS-1:0] request_resident_i,

    // Granted words, three cycles after the request
    output logic                               result_valid_o,
    output logic [NUM_CHANNELS-1:0][LEN_W-1:0] result_words_o
);

  `include "elw_assert.svh"

  // Placement never offers more than an 18-bit gap total, so the recurrence works on 18 bits
  localparam int unsigned CAPACITY_W = LEN_W + 2;
  localparam int unsigned SUM_W = CAPACITY_W + 1;
  localparam int unsigned SLOT_W = GRANT_COUNT_W + 1;
  localparam int unsigned NEED_W = LEN_W + 2;

  // Per-channel state, held for two channels so the single build shares the logic
  logic [1:0][CAPACITY_W-1:0] capacity_q;
  logic [1:0][CAPACITY_W-1:0] capacity_d;
  logic [1:0][SLOT_W-1:0] slots_q;
  logic [1:0][SLOT_W-1:0] slots_d;
  logic [SUM_W-1:0] capacity_sum_q;
  logic [SUM_W-1:0] capacity_sum_d;
  logic [NUM_ONUS-1:0] opened_q[2];

  logic [1:0] request_allowed;
  logic [1:0] request_resident;
  logic [1:0] budget_valid;
  channel_budget_t budget[2];

  // Need stage outputs
  logic [NEED_W-1:0] want_overhead;
  logic [NEED_W-1:0] want_double;
  logic [1:0] opened_before;
  logic same_onu;

  // Grant stage registers
  logic g_valid_q;
  onu_t g_onu_q;
  len_t g_want_q;
  logic [NEED_W-1:0] g_want_overhead_q;
  logic [NEED_W-1:0] g_want_double_q;
  logic [OVERHEAD_W-1:0] g_overhead_q;
  logic [1:0] g_allowed_q;
  logic g_home_q;
  logic [1:0] g_resident_q;
  logic [1:0] g_opened_q;
  logic g_same_onu_q;

  // Grant stage logic
  logic [1:0] opened;
  logic [1:0][OVERHEAD_W-1:0] overhead;
  logic [1:0][NEED_W-1:0] need;
  logic [1:0] slot_ok;
  logic [1:0] above_plain;
  logic [1:0] above_overhead;
  logic [1:0] fits_plain;
  logic [1:0] fits_overhead;
  logic [1:0][CAPACITY_W-1:0] remain_plain;
  logic [1:0][CAPACITY_W-1:0] remain_overhead;
  logic [1:0] above;
  logic [1:0] fits;
  logic [1:0][CAPACITY_W-1:0] remain;
  logic [SUM_W-1:0] sum_less_plain;
  logic [SUM_W-1:0] sum_less_overhead;
  logic [1:0][SUM_W-1:0] sum_less;
  logic [2:0] sum_fits_by_count;
  logic [2:0][SUM_W-1:0] sum_remain_by_count;
  logic sum_fits;
  logic [SUM_W-1:0] sum_remain;
  logic home;
  logic other;
  logic home_ok;
  logic home_full;
  logic other_ok;
  logic other_full;

  // Derive stage registers
  logic d_valid_q;
  onu_t d_onu_q;
  logic d_home_q;
  logic [1:0] d_granted_q;
  logic d_home_ok_q;
  logic d_home_full_q;
  logic d_other_ok_q;
  logic d_other_full_q;
  len_t d_want_q;
  logic [NEED_W-1:0] d_home_need_q;
  logic [CAPACITY_W-1:0] d_home_capacity_q;
  logic [OVERHEAD_W-1:0] d_home_overhead_q;
  logic [CAPACITY_W-1:0] d_other_capacity_q;
  logic [OVERHEAD_W-1:0] d_other_overhead_q;

  // Derive stage logic
  len_t home_words;
  len_t other_want;
  len_t other_words;

  // Result registers
  logic result_valid_q;
  logic [1:0][LEN_W-1:0] result_words_q;

  // Widen channel inputs to two channels
  always_comb begin
    request_allowed = '0;
    request_resident = '0;
    budget_valid = '0;
    budget[0] = '0;
    budget[1] = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      request_allowed[c] = request_allowed_i[c];
      request_resident[c] = request_resident_i[c];
      budget_valid[c] = budget_valid_i[c];
      budget[c] = budget_i[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Need stage
  // ---------------------------------------------------------------------------

  assign want_overhead = NEED_W'(request_want_i) + NEED_W'(request_overhead_i);
  assign want_double   = NEED_W'(request_want_i) + NEED_W'({request_overhead_i, 1'b0});

  // Forward the grant still in the derive stage, because its bitmap write lands next cycle
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      opened_before[c] = opened_q[c][request_onu_i] ||
          (d_valid_q && d_granted_q[c] && (d_onu_q == request_onu_i));
    end
  end

  assign same_onu = g_valid_q && (g_onu_q == request_onu_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
    end else begin
      g_valid_q <= request_valid_i && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    g_onu_q <= request_onu_i;
    g_want_q <= request_want_i;
    g_want_overhead_q <= want_overhead;
    g_want_double_q <= want_double;
    g_overhead_q <= request_overhead_i;
    g_allowed_q <= (request_want_i != '0) ? request_allowed : 2'b00;
    g_home_q <= request_home_i;
    g_resident_q <= request_resident;
    g_opened_q <= opened_before;
    g_same_onu_q <= same_onu;
  end

  // ---------------------------------------------------------------------------
  // Grant stage
  // ---------------------------------------------------------------------------

  // Compare with and without the burst overhead in parallel
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      above_plain[c] = capacity_q[c] != '0;
      above_overhead[c] = capacity_q[c] > CAPACITY_W'(g_overhead_q);
      fits_plain[c] = capacity_q[c] >= CAPACITY_W'(g_want_q);
      fits_overhead[c] = capacity_q[c] >= CAPACITY_W'(g_want_overhead_q);
      remain_plain[c] = capacity_q[c] - CAPACITY_W'(g_want_q);
      remain_overhead[c] = capacity_q[c] - CAPACITY_W'(g_want_overhead_q);
    end
  end

  // A partial home grant leaves the home channel empty, so the spill is checked against the sum
  assign sum_less_plain = capacity_sum_q - SUM_W'(g_want_q);
  assign sum_less_overhead = capacity_sum_q - SUM_W'(g_want_overhead_q);
  assign sum_remain_by_count[0] = sum_less_plain;
  assign sum_remain_by_count[1] = sum_less_overhead;
  assign sum_remain_by_count[2] = capacity_sum_q - SUM_W'(g_want_double_q);
  assign sum_fits_by_count[0] = capacity_sum_q >= SUM_W'(g_want_q);
  assign sum_fits_by_count[1] = capacity_sum_q >= SUM_W'(g_want_overhead_q);
  assign sum_fits_by_count[2] = capacity_sum_q >= SUM_W'(g_want_double_q);

  // Select by the opened status, completed with the grant of the queue just ahead
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      opened[c] = g_opened_q[c] || (g_same_onu_q && d_valid_q && d_granted_q[c]);
      overhead[c] = opened[c] ? '0 : g_overhead_q;
      need[c] = opened[c] ? NEED_W'(g_want_q) : g_want_overhead_q;
      slot_ok[c] = g_resident_q[c] || (slots_q[c] != '0);
      above[c] = opened[c] ? above_plain[c] : above_overhead[c];
      fits[c] = opened[c] ? fits_plain[c] : fits_overhead[c];
      remain[c] = opened[c] ? remain_plain[c] : remain_overhead[c];
      sum_less[c] = opened[c] ? sum_less_plain : sum_less_overhead;
    end
    case (opened)
      2'b11: begin
        sum_fits   = sum_fits_by_count[0];
        sum_remain = sum_remain_by_count[0];
      end
      2'b00: begin
        sum_fits   = sum_fits_by_count[2];
        sum_remain = sum_remain_by_count[2];
      end
      default: begin
        sum_fits   = sum_fits_by_count[1];
        sum_remain = sum_remain_by_count[1];
      end
    endcase
  end

  assign home = g_home_q;
  assign other = !g_home_q;
  assign home_ok = g_valid_q && g_allowed_q[home] && slot_ok[home] && above[home];
  assign home_full = home_ok && fits[home];
  assign other_ok = g_valid_q && g_allowed_q[other] && !home_full && slot_ok[other] && above[other];
  assign other_full = other_ok && (home_ok ? sum_fits : fits[other]);

  // Step capacity, slots and their sum
  always_comb begin
    capacity_d = capacity_q;
    slots_d = slots_q;
    capacity_sum_d = capacity_sum_q;

    if (home_full) begin
      capacity_d[home] = remain[home];
    end else if (home_ok) begin
      capacity_d[home] = '0;
    end

    if (other_full) begin
      capacity_d[other] = home_ok ? sum_remain[CAPACITY_W-1:0] : remain[other];
    end else if (other_ok) begin
      capacity_d[other] = '0;
    end

    if (home_full) begin
      capacity_sum_d = sum_less[home];
    end else if (home_ok) begin
      if (other_full) begin
        capacity_sum_d = sum_remain;
      end else if (other_ok) begin
        capacity_sum_d = '0;
      end else begin
        capacity_sum_d = SUM_W'(capacity_q[other]);
      end
    end else if (other_full) begin
      capacity_sum_d = sum_less[other];
    end else if (other_ok) begin
      capacity_sum_d = SUM_W'(capacity_q[home]);
    end

    if (home_ok && !g_resident_q[home]) begin
      slots_d[home] = slots_q[home] - 1'b1;
    end
    if (other_ok && !g_resident_q[other]) begin
      slots_d[other] = slots_q[other] - 1'b1;
    end
  end

  // Load budgets and advance the recurrence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capacity_q <= '0;
      slots_q <= '0;
      capacity_sum_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (budget_valid[c]) begin
          capacity_q[c] <= CAPACITY_W'(budget[c].capacity);
          slots_q[c] <= budget[c].slots;
        end else begin
          capacity_q[c] <= capacity_d[c];
          slots_q[c] <= slots_d[c];
        end
      end
      if (sum_load_i) begin
        capacity_sum_q <= SUM_W'(capacity_q[0]) + SUM_W'(capacity_q[1]);
      end else begin
        capacity_sum_q <= capacity_sum_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      d_granted_q <= '0;
    end else begin
      d_valid_q <= g_valid_q && !abort_i;
      d_granted_q[home] <= home_ok;
      d_granted_q[other] <= other_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    d_onu_q <= g_onu_q;
    d_home_q <= home;
    d_home_ok_q <= home_ok;
    d_home_full_q <= home_full;
    d_other_ok_q <= other_ok;
    d_other_full_q <= other_full;
    d_want_q <= g_want_q;
    d_home_need_q <= need[home];
    d_home_capacity_q <= capacity_q[home];
    d_home_overhead_q <= overhead[home];
    d_other_capacity_q <= capacity_q[other];
    d_other_overhead_q <= overhead[other];
  end

  // ---------------------------------------------------------------------------
  // Derive stage
  // ---------------------------------------------------------------------------

  // Take the granted words from the capacities seen in the grant stage
  always_comb begin
    if (d_home_full_q) begin
      home_words = d_want_q;
      other_want = '0;
    end else if (d_home_ok_q) begin
      home_words = LEN_W'(d_home_capacity_q - CAPACITY_W'(d_home_overhead_q));
      other_want = LEN_W'(CAPACITY_W'(d_home_need_q) - d_home_capacity_q);
    end else begin
      home_words = '0;
      other_want = d_want_q;
    end

    if (d_other_full_q) begin
      other_words = other_want;
    end else if (d_other_ok_q) begin
      other_words = LEN_W'(d_other_capacity_q - CAPACITY_W'(d_other_overhead_q));
    end else begin
      other_words = '0;
    end
  end

  // Mark ONUs opened by this build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q[0] <= '0;
      opened_q[1] <= '0;
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= d_valid_q && !abort_i;
      if (clear_i) begin
        opened_q[0] <= '0;
        opened_q[1] <= '0;
      end else if (d_valid_q) begin
        for (int c = 0; c < 2; c++) begin
          if (d_granted_q[c]) begin
            opened_q[c][d_onu_q] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    result_words_q[d_home_q]  <= home_words;
    result_words_q[!d_home_q] <= other_words;
  end

  assign result_valid_o = result_valid_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      result_words_o[c] = result_words_q[c];
    end
  end

  // Budget checks
  logic home_partial;

  assign home_partial = d_valid_q && d_home_ok_q && !d_home_full_q;

  `ELW_ASSERT(budget_not_in_pass, clk_i, rst_ni,
              (|budget_valid_i) |-> !(request_valid_i || g_valid_q || d_valid_q))
  `ELW_ASSERT(
      budget_within_width, clk_i, rst_ni,
      (budget_valid[0] || budget_valid[1]) |-> ((!budget_valid[0] || (budget[0].capacity >> CAPACITY_W) == '0) && (!budget_valid[1] || (budget[1].capacity >> CAPACITY_W) == '0)))
  `ELW_ASSERT(clear_not_in_pass, clk_i, rst_ni, clear_i |-> !(g_valid_q || d_valid_q))
  `ELW_ASSERT(home_before_other, clk_i, rst_ni, (g_valid_q && other_ok) |-> !home_full)
  `ELW_ASSERT_F(single_channel_idle, clk_i, rst_ni,
                (NUM_CHANNELS > 1) || (capacity_q[1] == '0 && !d_granted_q[1]))
  `ELW_ASSERT_F(derive_partial_home, clk_i, rst_ni,
                !home_partial || (d_home_capacity_q < CAPACITY_W'(d_home_need_q)))
  `ELW_ASSERT(result_within_want, clk_i, rst_ni,
              d_valid_q |-> (({1'b0, home_words} + {1'b0, other_words}) <= {1'b0, d_want_q}))
  `ELW_ASSERT_KNOWN(result_valid_known, clk_i, rst_ni, result_valid_o)

endmodule
