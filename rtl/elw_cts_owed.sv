// Words owed by queues that lost their slot

module elw_cts_owed
  import elw_pkg::*;
#(
    localparam int unsigned WORDS_W = LEN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Counts of a slot that a commit gives to another queue
    input logic                 evict_valid_i,
    input queue_t               evict_queue_i,
    input logic   [WORDS_W-1:0] evict_outstanding_i,
    input logic   [WORDS_W-1:0] evict_sealed_i,
    input logic   [WORDS_W-1:0] evict_debited_i,

    // Counts handed back to a queue that takes a slot again
    input  logic                 claim_valid_i,
    input  queue_t               claim_queue_i,
    output logic                 claim_hit_o,
    output logic   [WORDS_W-1:0] claim_outstanding_o,
    output logic   [WORDS_W-1:0] claim_sealed_o,
    output logic   [WORDS_W-1:0] claim_debited_o,

    // Sealed and released words of a queue without a slot
    input logic                 sealed_valid_i,
    input queue_t               sealed_queue_i,
    input logic   [WORDS_W-1:0] sealed_words_i,
    input logic                 release_valid_i,
    input queue_t               release_queue_i,
    input logic   [WORDS_W-1:0] release_words_i,

    // Final sweep query and credit, one cycle after each arrives
    input  logic                 query_i,
    input  queue_t               query_queue_i,
    output logic   [WORDS_W-1:0] debit_words_o,
    input  logic                 refresh_i,
    input  queue_t               refresh_queue_i,

    // No queue without a slot owes admitted words
    output logic zero_o
);

  `include "elw_assert.svh"

  // Keep one record per slot. A queue owes words only for the frames before
  // the boundary of the commit that took its slot, and the final sweep after
  // the seal of the frame before the boundary debits them. One commit frees
  // at most every slot.
  localparam int unsigned RECORDS = FH_QUEUES;
  localparam int unsigned INDEX_W = $clog2(RECORDS);
  localparam int unsigned WIDE_W = WORDS_W + 2;
  localparam logic [WORDS_W-1:0] WORDS_MAX = '1;

  logic [RECORDS-1:0] valid_q;
  queue_t queue_q[RECORDS];
  logic [WORDS_W-1:0] outstanding_q[RECORDS];
  logic [WORDS_W-1:0] sealed_q[RECORDS];
  logic [WORDS_W-1:0] debited_q[RECORDS];

  logic [RECORDS-1:0] evict_hits;
  logic [RECORDS-1:0] free;
  logic [RECORDS-1:0] place;
  logic [RECORDS-1:0] taken;
  logic [RECORDS-1:0] claim_hits;
  logic [RECORDS-1:0] sealed_hits;
  logic [RECORDS-1:0] release_hits;
  logic [RECORDS-1:0] query_hits;
  logic [RECORDS-1:0] refresh_hits;

  logic [RECORDS-1:0] first_free_q;
  logic [RECORDS-1:0] idle;
  logic debit_valid_q;
  logic [INDEX_W-1:0] debit_index_q;
  logic refresh_valid_q;
  logic [INDEX_W-1:0] refresh_index_q;
  logic [INDEX_W-1:0] query_index;
  logic [INDEX_W-1:0] refresh_index;
  logic [INDEX_W-1:0] claim_index;

  logic [WORDS_W-1:0] outstanding_d[RECORDS];
  logic [WORDS_W-1:0] sealed_d[RECORDS];
  logic [WORDS_W-1:0] debited_d[RECORDS];

  // Add and take words in one sum, floored at zero and saturating
  function automatic logic [WORDS_W-1:0] settle(
      input logic [WORDS_W-1:0] value, input logic [WORDS_W-1:0] first,
      input logic [WORDS_W-1:0] second, input logic [WORDS_W:0] removed);
    logic signed [WIDE_W-1:0] total;

    total = $signed({2'b0, value}) + $signed({2'b0, first}) + $signed({2'b0, second}) -
        $signed({1'b0, removed});
    if (total < 0) begin
      return '0;
    end else if (total > $signed({2'b0, WORDS_MAX})) begin
      return WORDS_MAX;
    end
    return total[WORDS_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Record matches
  // ---------------------------------------------------------------------------

  // Match by queue. A queue has at most one record, so every match is one-hot.
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      evict_hits[r] = valid_q[r] && (queue_q[r] == evict_queue_i);
      claim_hits[r] = valid_q[r] && (queue_q[r] == claim_queue_i);
      query_hits[r] = valid_q[r] && (queue_q[r] == query_queue_i);
      refresh_hits[r] = valid_q[r] && (queue_q[r] == refresh_queue_i);
      free[r] = !valid_q[r];
    end
  end

  // Place an evicted queue in the first free record. A queue that holds a slot has claimed its
  // record, so an evicted queue has none. The first free record is found a cycle ahead, which
  // holds because evictions lie at least two cycles apart and only a placement takes a record.
  always_comb begin
    place = evict_valid_i ? first_free_q : '0;
    taken = place;
  end

  // Match sealed and released words. None arrives with an eviction, since no sweep runs during
  // the install pass.
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      sealed_hits[r]  = sealed_valid_i && valid_q[r] && (queue_q[r] == sealed_queue_i);
      release_hits[r] = release_valid_i && valid_q[r] && (queue_q[r] == release_queue_i);
    end
  end

  always_comb begin
    query_index   = '0;
    refresh_index = '0;
    claim_index   = '0;
    for (int r = 0; r < RECORDS; r++) begin
      query_index   = query_index | (query_hits[r] ? INDEX_W'(r) : '0);
      refresh_index = refresh_index | (refresh_hits[r] ? INDEX_W'(r) : '0);
      claim_index   = claim_index | (claim_hits[r] ? INDEX_W'(r) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      logic debit;
      logic refresh;
      logic [WORDS_W-1:0] base_outstanding;
      logic [WORDS_W-1:0] base_sealed;
      logic [WORDS_W-1:0] base_debited;

      debit = debit_valid_q && (debit_index_q == INDEX_W'(r));
      refresh = refresh_valid_q && (refresh_index_q == INDEX_W'(r));
      base_outstanding = place[r] ? '0 : outstanding_q[r];
      base_sealed = (place[r] || debit) ? '0 : sealed_q[r];
      base_debited = (place[r] || refresh) ? '0 : debited_q[r];

      // Debited words leave the outstanding count with the credit after their debit
      outstanding_d[r] = settle(
        base_outstanding,
        taken[r] ? evict_outstanding_i : '0,
        '0,
        (WORDS_W + 1)'(release_hits[r] ? release_words_i : '0) +
            (WORDS_W + 1)'((refresh && !place[r]) ? debited_q[r] : '0)
      );
      sealed_d[r] = settle(base_sealed, taken[r] ? evict_sealed_i : '0,
                           sealed_hits[r] ? sealed_words_i : '0, '0);
      debited_d[r] = settle(base_debited, taken[r] ? evict_debited_i : '0,
                            (debit && !place[r]) ? sealed_q[r] : '0, '0);
    end
  end

  // Find the records that owe nothing and take nothing in this cycle
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      idle[r] = ((outstanding_q[r] | sealed_q[r] | debited_q[r]) == '0) && !taken[r] &&
          !sealed_hits[r] && !release_hits[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_free_q <= '0;
      for (int r = 0; r < RECORDS; r++) begin
        queue_q[r] <= '0;
        outstanding_q[r] <= '0;
        sealed_q[r] <= '0;
        debited_q[r] <= '0;
      end
      debit_valid_q   <= 1'b0;
      debit_index_q   <= '0;
      refresh_valid_q <= 1'b0;
      refresh_index_q <= '0;
    end else begin
      debit_valid_q <= query_i && (query_hits != '0);
      debit_index_q <= query_index;
      refresh_valid_q <= refresh_i && (refresh_hits != '0);
      refresh_index_q <= refresh_index;

      first_free_q <= free & ~(free - RECORDS'(1));

      // Free a record in the cycle after its queue owes nothing, or when its queue takes a slot
      // again. Testing the registered counts keeps the sums off the valid bits.
      for (int r = 0; r < RECORDS; r++) begin
        outstanding_q[r] <= outstanding_d[r];
        sealed_q[r] <= sealed_d[r];
        debited_q[r] <= debited_d[r];
        if (place[r]) begin
          queue_q[r] <= evict_queue_i;
        end
        valid_q[r] <= place[r] || (valid_q[r] && !idle[r] && !(claim_valid_i && claim_hits[r]));
        if (claim_valid_i && claim_hits[r]) begin
          outstanding_q[r] <= '0;
          sealed_q[r] <= '0;
          debited_q[r] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign debit_words_o = debit_valid_q ? sealed_q[debit_index_q] : '0;

  assign claim_hit_o = claim_valid_i && (claim_hits != '0);
  // Hand over the registered counts, since nothing lands on a record in its claim cycle
  assign claim_outstanding_o = outstanding_q[claim_index];
  assign claim_sealed_o = sealed_q[claim_index];
  assign claim_debited_o = debited_q[claim_index];

  always_comb begin
    zero_o = 1'b1;
    for (int r = 0; r < RECORDS; r++) begin
      if (valid_q[r] && (outstanding_q[r] != '0)) begin
        zero_o = 1'b0;
      end
    end
  end

  `ELW_ASSERT_F(record_free, clk_i, rst_ni, !(evict_valid_i && (first_free_q == '0)))
  `ELW_ASSERT_F(evicted_without_record, clk_i, rst_ni, !(evict_valid_i && (evict_hits != '0)))
  `ELW_ASSERT_F(no_words_on_evict, clk_i, rst_ni,
                !(evict_valid_i && (sealed_valid_i || release_valid_i)))
  `ELW_ASSERT_F(one_record_per_queue, clk_i, rst_ni, $onehot0(evict_hits) && $onehot0(claim_hits)
                && $onehot0(query_hits) && $onehot0(refresh_hits))
  `ELW_ASSERT(evict_apart, clk_i, rst_ni, evict_valid_i |=> !evict_valid_i)
  `ELW_ASSERT_F(first_free_current, clk_i, rst_ni,
                !(evict_valid_i && ((first_free_q & valid_q) != '0)))
  `ELW_ASSERT_F(claim_untouched, clk_i, rst_ni,
                !(claim_valid_i && ((claim_hits & (sealed_hits | release_hits)) != '0)))
  `ELW_ASSERT_F(claim_apart_from_sweep, clk_i, rst_ni,
                !(claim_valid_i && (debit_valid_q || refresh_valid_q)))
  `ELW_ASSERT_F(claim_not_evicted, clk_i, rst_ni,
                !(claim_valid_i && evict_valid_i && (claim_queue_i == evict_queue_i)))

endmodule
