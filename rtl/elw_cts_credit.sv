// Fronthaul credit mirror and outstanding words

module elw_cts_credit
  import elw_pkg::*;
#(
    localparam int unsigned SLOT_W  = $clog2(FH_QUEUES),
    localparam int unsigned WORDS_W = LEN_W + 1,
    localparam int unsigned SUM_W   = LEN_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Match table
    input  logic   [FH_QUEUES-1:0] slot_valid_i,
    input  queue_t                 slot_queue_i      [FH_QUEUES],
    input  logic                   slot_reset_i,
    input  logic   [   SLOT_W-1:0] slot_reset_index_i,
    input  queue_t                 slot_reset_queue_i,
    output logic   [FH_QUEUES-1:0] outstanding_zero_o,
    output logic                   owed_zero_o,

    // Admission
    input  logic [ SLOT_W-1:0] rate_slot_i,
    output logic [BURST_W-1:0] rate_mirror_o,
    output logic [WORDS_W-1:0] rate_outstanding_o,
    input  logic               admit_valid_i,
    input  logic [ SLOT_W-1:0] admit_slot_i,
    input  logic [WORDS_W-1:0] admit_words_i,

    // Sweeps, with the queue that made each booking
    input logic                sealed_valid_i,
    input queue_t              sealed_queue_i,
    input logic   [ SUM_W-1:0] sealed_words_i,
    input logic                release_valid_i,
    input logic   [SLOT_W-1:0] release_slot_i,
    input queue_t              release_queue_i,
    input len_t                release_words_i,

    // Final sweep of the allocator
    input  logic                 fh_query_i,
    input  queue_t               fh_query_queue_i,
    output logic       [LEN_W:0] fh_debit_words_o,
    input  logic                 fh_mirror_valid_i,
    input  fh_mirror_t           fh_mirror_i,

    // Host table reads
    /* verilator lint_off UNUSEDSIGNAL */
    // The fronthaul table is shared by the channels and never written
    input  table_req_t table_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output table_rsp_t table_rsp_o
);

  `include "elw_assert.svh"

  localparam int unsigned SLOTS = FH_QUEUES;
  localparam int unsigned WIDE_W = WORDS_W + 2;
  localparam logic [WORDS_W-1:0] WORDS_MAX = '1;

  logic [BURST_W-1:0] mirror_q[SLOTS];
  logic [WORDS_W-1:0] outstanding_q[SLOTS];
  logic [WORDS_W-1:0] sealed_q[SLOTS];
  logic [WORDS_W-1:0] debited_q[SLOTS];

  // Final sweep query, answered FH_LATENCY cycles later
  logic [SLOTS-1:0] query_hits;
  logic query_hit;
  logic [SLOT_W-1:0] query_slot;
  logic debit_valid_q;
  logic [SLOT_W-1:0] debit_slot_q;
  logic [WORDS_W-1:0] debit_words;
  logic [WORDS_W-1:0] debit_q;
  logic [WORDS_W-1:0] owed_debit;
  logic [WORDS_W:0] debit_total;

  // Mirror refresh, applied one cycle after it arrives
  logic [SLOTS-1:0] mirror_hits;
  logic mirror_hit;
  logic [SLOT_W-1:0] mirror_slot;
  logic refresh_valid_q;
  logic [SLOT_W-1:0] refresh_slot_q;
  logic [BURST_W-1:0] refresh_credit_q;
  logic [WORDS_W-1:0] refresh_words;

  // Sealed and released words, each at the slot of the queue that made the booking
  logic sealed_valid_q;
  queue_t sealed_queue_q;
  logic [SUM_W-1:0] sealed_words_q;
  logic [SLOTS-1:0] sealed_hits;
  logic sealed_found;
  logic sealed_found_q;
  logic sealed_hit;
  logic [SLOT_W-1:0] sealed_slot_d;
  logic [SLOT_W-1:0] sealed_slot;
  logic [SLOTS-1:0] release_hits;
  logic release_hit;
  logic [SLOT_W-1:0] release_slot;
  logic release_at_own;
  logic release_valid_q;
  logic [SLOT_W-1:0] release_slot_q;
  logic owed_release_valid_q;
  queue_t owed_release_queue_q;
  logic [WORDS_W-1:0] owed_release_words_q;
  logic [WORDS_W-1:0] release_words_q;
  logic [WORDS_W-1:0] sealed_amount;

  // Outstanding count, one new value per source
  logic [WORDS_W-1:0] after_admit;
  logic [WORDS_W-1:0] after_release;
  logic [WORDS_W-1:0] after_refresh;

  // Sealed and debited counts
  logic [WORDS_W-1:0] sealed_added;
  logic [WORDS_W-1:0] debited_added;

  // Credit of every queue after its last final sweep
  logic [NUM_QUEUES-1:0] credit_known_q;
  logic [BURST_W-1:0] credit_read;
  queue_t reset_queue;
  logic load_valid_q;
  logic [SLOT_W-1:0] load_slot_q;
  queue_t load_queue_q;
  logic load_known_q;

  // Counts that leave a slot with its queue, handed to the owed records a cycle later
  logic evict_valid;
  logic [WORDS_W-1:0] evict_outstanding;
  logic [WORDS_W-1:0] evict_sealed;
  logic [WORDS_W-1:0] evict_debited;
  logic evict_valid_q;
  logic records_zero;
  logic owed_zero_q;
  queue_t evict_queue_q;
  logic [WORDS_W-1:0] evict_outstanding_q;
  logic [WORDS_W-1:0] evict_sealed_q;
  logic [WORDS_W-1:0] evict_debited_q;
  logic claim_hit;
  logic [WORDS_W-1:0] claim_outstanding;
  logic [WORDS_W-1:0] claim_sealed;
  logic [WORDS_W-1:0] claim_debited;

  // Host reads
  logic ack_q;
  logic [31:0] rdata_q;
  logic [SLOT_W-1:0] table_slot;

  // Apply every change that lands on one slot in this cycle, floored at zero
  function automatic logic [WORDS_W-1:0] settle(
      input logic [WORDS_W-1:0] value, input logic [SLOT_W-1:0] slot, input logic admit,
      input logic [SLOT_W-1:0] admit_slot, input logic [WORDS_W-1:0] admit_words, input logic freed,
      input logic [SLOT_W-1:0] freed_slot, input logic [WORDS_W-1:0] freed_words, input logic debit,
      input logic [SLOT_W-1:0] debit_slot, input logic [WORDS_W-1:0] debit_amount);
    logic signed [WIDE_W-1:0] added;
    logic signed [WIDE_W-1:0] released;
    logic signed [WIDE_W-1:0] debited;
    logic signed [WIDE_W-1:0] total;

    // Gate each change and add them in one sum, so that synthesis builds one
    // carry-save tree instead of a chain of adders behind selects
    added = (admit && (admit_slot == slot)) ? $signed({2'b0, admit_words}) : '0;
    released = (freed && (freed_slot == slot)) ? $signed({2'b0, freed_words}) : '0;
    debited = (debit && (debit_slot == slot)) ? $signed({2'b0, debit_amount}) : '0;
    total = $signed({2'b0, value}) + added - released - debited;
    if (total < 0) begin
      return '0;
    end else if (total > $signed({2'b0, WORDS_MAX})) begin
      return WORDS_MAX;
    end
    return total[WORDS_W-1:0];
  endfunction

  // Find the slots of the queried, the refreshed and the owing queues. A
  // queue holds at most one slot, so the hits are one-hot and an OR of the
  // indices needs no priority chain.
  always_comb begin
    query_hit    = 1'b0;
    query_slot   = '0;
    mirror_hit   = 1'b0;
    mirror_slot  = '0;
    sealed_slot_d = '0;
    release_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      query_hits[s] = slot_valid_i[s] && (slot_queue_i[s] == fh_query_queue_i);
      mirror_hits[s] = slot_valid_i[s] && (slot_queue_i[s] == fh_mirror_i.queue);
      sealed_hits[s] = slot_valid_i[s] && (slot_queue_i[s] == sealed_queue_i);
      release_hits[s] = slot_valid_i[s] && (slot_queue_i[s] == release_queue_i);
      query_slot = query_slot | (query_hits[s] ? SLOT_W'(s) : '0);
      mirror_slot = mirror_slot | (mirror_hits[s] ? SLOT_W'(s) : '0);
      sealed_slot_d = sealed_slot_d | (sealed_hits[s] ? SLOT_W'(s) : '0);
      release_slot = release_slot | (release_hits[s] ? SLOT_W'(s) : '0);
    end
    query_hit = query_hits != '0;
    mirror_hit = mirror_hits != '0;
    sealed_found = sealed_hits != '0;
    sealed_hit = sealed_valid_q && sealed_found_q;
    release_hit = release_valid_i && (release_hits != '0);
  end

  assign release_at_own = slot_valid_i[release_slot_i] &&
      (slot_queue_i[release_slot_i] == release_queue_i);

  assign debit_words = sealed_q[debit_slot_q];
  assign refresh_words = debited_q[refresh_slot_q];
  assign sealed_amount = (sealed_words_q > SUM_W'(WORDS_MAX)) ? WORDS_MAX :
      WORDS_W'(sealed_words_q);

  always_comb begin
    after_admit = settle(
      outstanding_q[admit_slot_i],
      admit_slot_i,
      admit_valid_i,
      admit_slot_i,
      admit_words_i,
      release_valid_q,
      release_slot_q,
      release_words_q,
      refresh_valid_q,
      refresh_slot_q,
      refresh_words
    );
    after_release = settle(
      outstanding_q[release_slot_q],
      release_slot_q,
      admit_valid_i,
      admit_slot_i,
      admit_words_i,
      release_valid_q,
      release_slot_q,
      release_words_q,
      refresh_valid_q,
      refresh_slot_q,
      refresh_words
    );
    after_refresh = settle(
      outstanding_q[refresh_slot_q],
      refresh_slot_q,
      admit_valid_i,
      admit_slot_i,
      admit_words_i,
      release_valid_q,
      release_slot_q,
      release_words_q,
      refresh_valid_q,
      refresh_slot_q,
      refresh_words
    );
    evict_outstanding = settle(
      outstanding_q[slot_reset_index_i],
      slot_reset_index_i,
      admit_valid_i,
      admit_slot_i,
      admit_words_i,
      release_valid_q,
      release_slot_q,
      release_words_q,
      refresh_valid_q,
      refresh_slot_q,
      refresh_words
    );
  end

  // Add a sealed frame's words, saturating
  always_comb begin
    logic [SUM_W:0] total;

    total = (debit_valid_q && (debit_slot_q == sealed_slot)) ? '0 :
        (SUM_W + 1)'(sealed_q[sealed_slot]);
    total = total + (SUM_W + 1)'(sealed_words_q);
    sealed_added = (total > (SUM_W + 1)'(WORDS_MAX)) ? WORDS_MAX : total[WORDS_W-1:0];
  end

  // Add the words of a query to those whose credit has not come back, saturating
  always_comb begin
    logic [WORDS_W:0] total;

    total = (refresh_valid_q && (refresh_slot_q == debit_slot_q)) ? '0 :
        (WORDS_W + 1)'(debited_q[debit_slot_q]);
    total = total + (WORDS_W + 1)'(debit_words);
    debited_added = total[WORDS_W] ? WORDS_MAX : total[WORDS_W-1:0];
  end

  // Take the counts of a slot that a commit gives to another queue, with the
  // changes of this cycle
  always_comb begin
    evict_sealed = sealed_q[slot_reset_index_i];
    if (sealed_hit && (sealed_slot == slot_reset_index_i)) begin
      evict_sealed = sealed_added;
    end else if (debit_valid_q && (debit_slot_q == slot_reset_index_i)) begin
      evict_sealed = '0;
    end

    evict_debited = debited_q[slot_reset_index_i];
    if (debit_valid_q && (debit_slot_q == slot_reset_index_i)) begin
      evict_debited = debited_added;
    end else if (refresh_valid_q && (refresh_slot_q == slot_reset_index_i)) begin
      evict_debited = '0;
    end

    evict_valid = slot_reset_i && ((evict_outstanding | evict_sealed | evict_debited) != '0);
  end

  // ---------------------------------------------------------------------------
  // Queues that lost their slot
  // ---------------------------------------------------------------------------

  elw_cts_owed u_owed (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .evict_valid_i      (evict_valid_q),
      .evict_queue_i      (evict_queue_q),
      .evict_outstanding_i(evict_outstanding_q),
      .evict_sealed_i     (evict_sealed_q),
      .evict_debited_i    (evict_debited_q),
      .claim_valid_i      (load_valid_q),
      .claim_queue_i      (load_queue_q),
      .claim_hit_o        (claim_hit),
      .claim_outstanding_o(claim_outstanding),
      .claim_sealed_o     (claim_sealed),
      .claim_debited_o    (claim_debited),
      .sealed_valid_i     (sealed_valid_q && !sealed_found_q),
      .sealed_queue_i     (sealed_queue_q),
      .sealed_words_i     (sealed_amount),
      .release_valid_i    (owed_release_valid_q),
      .release_queue_i    (owed_release_queue_q),
      .release_words_i    (owed_release_words_q),
      .query_i            (fh_query_i),
      .query_queue_i      (fh_query_queue_i),
      .debit_words_o      (owed_debit),
      .refresh_i          (fh_mirror_valid_i),
      .refresh_queue_i    (fh_mirror_i.queue),
      .zero_o             (records_zero)
  );

  // ---------------------------------------------------------------------------
  // Credit of every queue
  // ---------------------------------------------------------------------------

  // Keep the credit that every final sweep returns, for the queue that takes a slot later
  assign reset_queue = slot_queue_i[slot_reset_index_i];

  elw_ram_1r1w #(
      .WIDTH(BURST_W),
      .DEPTH(NUM_QUEUES)
  ) u_credit_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (slot_reset_i),
      .raddr_i(reset_queue),
      .rdata_o(credit_read),
      .write_i(fh_mirror_valid_i),
      .waddr_i(fh_mirror_i.queue),
      .wdata_i(fh_mirror_i.credit)
  );

  // Register the counts that leave a slot, so that the slot select and its sum stay apart from
  // the record search. The record takes them in the load cycle, and the owed words of the queue
  // that arrive in that cycle meet the record placed then.
  // Report the owed words a cycle late, counting an eviction in flight as owed. Words reach a
  // record only through an eviction, so a late report never shows idle while one owes words.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_zero_q <= 1'b1;
    end else begin
      owed_zero_q <= records_zero && !slot_reset_i && !evict_valid_q;
    end
  end

  assign owed_zero_o = owed_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= 1'b0;
      evict_queue_q <= '0;
      evict_outstanding_q <= '0;
      evict_sealed_q <= '0;
      evict_debited_q <= '0;
    end else begin
      evict_valid_q <= evict_valid;
      evict_queue_q <= slot_reset_queue_i;
      evict_outstanding_q <= evict_outstanding;
      evict_sealed_q <= evict_sealed;
      evict_debited_q <= evict_debited;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_known_q <= '0;
      load_valid_q <= 1'b0;
      load_slot_q <= '0;
      load_queue_q <= '0;
      load_known_q <= 1'b0;
    end else begin
      if (fh_mirror_valid_i) begin
        credit_known_q[fh_mirror_i.queue] <= 1'b1;
      end
      load_valid_q <= slot_reset_i;
      load_slot_q  <= slot_reset_index_i;
      load_queue_q <= reset_queue;
      load_known_q <= credit_known_q[reset_queue];
    end
  end

  // ---------------------------------------------------------------------------
  // Counts of each slot's queue
  // ---------------------------------------------------------------------------

  // The sealed words of a query leave the outstanding count only with the
  // credit that the bucket returns after their debit. The mirror and the
  // outstanding count therefore change in the same cycle, and no rate check
  // sees the debit on one side only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        mirror_q[s] <= '0;
        outstanding_q[s] <= '0;
        sealed_q[s] <= '0;
        debited_q[s] <= '0;
      end
      debit_valid_q <= 1'b0;
      debit_slot_q <= '0;
      debit_q <= '0;
      refresh_valid_q <= 1'b0;
      refresh_slot_q <= '0;
      refresh_credit_q <= '0;
      sealed_valid_q <= 1'b0;
      sealed_queue_q <= '0;
      sealed_words_q <= '0;
      sealed_found_q <= 1'b0;
      sealed_slot <= '0;
      release_valid_q <= 1'b0;
      release_slot_q <= '0;
      release_words_q <= '0;
      owed_release_valid_q <= 1'b0;
      owed_release_queue_q <= '0;
      owed_release_words_q <= '0;
    end else begin
      debit_valid_q <= fh_query_i && query_hit;
      debit_slot_q <= query_slot;
      debit_q <= debit_total[WORDS_W] ? WORDS_MAX : debit_total[WORDS_W-1:0];
      refresh_valid_q <= fh_mirror_valid_i && mirror_hit;
      refresh_slot_q <= mirror_slot;
      refresh_credit_q <= fh_mirror_i.credit;
      // Register the sealed words with the slot of their queue, found before the register
      sealed_valid_q <= sealed_valid_i;
      sealed_queue_q <= sealed_queue_i;
      sealed_words_q <= sealed_words_i;
      sealed_found_q <= sealed_found;
      sealed_slot <= sealed_slot_d;

      // Register a release at its slot, which keeps the slot search off the admission write, or
      // for the owed records when its queue holds no slot
      release_valid_q <= release_hit;
      release_slot_q <= release_slot;
      release_words_q <= WORDS_W'(release_words_i);
      owed_release_valid_q <= release_valid_i && !release_hit;
      owed_release_queue_q <= release_queue_i;
      owed_release_words_q <= WORDS_W'(release_words_i);

      // Outstanding words
      if (refresh_valid_q) begin
        outstanding_q[refresh_slot_q] <= after_refresh;
      end
      if (release_valid_q) begin
        outstanding_q[release_slot_q] <= after_release;
      end
      if (admit_valid_i) begin
        outstanding_q[admit_slot_i] <= after_admit;
      end

      // Sealed words since the last query
      if (debit_valid_q) begin
        sealed_q[debit_slot_q] <= '0;
      end
      if (sealed_hit) begin
        sealed_q[sealed_slot] <= sealed_added;
      end

      // Debited words until the credit comes back
      if (refresh_valid_q) begin
        debited_q[refresh_slot_q] <= '0;
      end
      if (debit_valid_q) begin
        debited_q[debit_slot_q] <= debited_added;
      end

      // Move the counts of a slot that a commit gives to another queue to the owed records
      if (slot_reset_i) begin
        outstanding_q[slot_reset_index_i] <= '0;
        sealed_q[slot_reset_index_i] <= '0;
        debited_q[slot_reset_index_i] <= '0;
      end

      // Load the new queue's credit and any counts it still owes from an earlier slot
      if (load_valid_q) begin
        mirror_q[load_slot_q] <= load_known_q ? credit_read : '0;
        if (claim_hit) begin
          outstanding_q[load_slot_q] <= claim_outstanding;
          sealed_q[load_slot_q] <= claim_sealed;
          debited_q[load_slot_q] <= claim_debited;
        end
      end

      // Credit mirror
      if (refresh_valid_q) begin
        mirror_q[refresh_slot_q] <= refresh_credit_q;
      end
    end
  end

  assign debit_total = (WORDS_W + 1)'(debit_valid_q ? debit_words : '0) +
      (WORDS_W + 1)'(owed_debit);

  assign fh_debit_words_o = debit_q;
  assign rate_mirror_o = mirror_q[rate_slot_i];
  assign rate_outstanding_o = outstanding_q[rate_slot_i];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      outstanding_zero_o[s] = outstanding_q[s] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Host reads of the fronthaul table, writes are acknowledged and ignored
  // ---------------------------------------------------------------------------

  assign table_slot = table_req_i.index[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= table_req_i.valid && (table_req_i.table_id == TBL_FRONTHAUL) && !ack_q;
      rdata_q <= '0;
      if (!table_req_i.write && (table_req_i.index < 10'(SLOTS))) begin
        unique case (table_req_i.word)
          2'd0: begin
            rdata_q[31] <= slot_valid_i[table_slot];
            rdata_q[QUEUE_W-1:0] <= slot_queue_i[table_slot];
          end
          2'd1: rdata_q <= 32'(mirror_q[table_slot]);
          2'd2: rdata_q <= 32'(outstanding_q[table_slot]);
          default: rdata_q <= '0;
        endcase
      end
    end
  end

  assign table_rsp_o.ack = ack_q;
  assign table_rsp_o.rdata = rdata_q;
  assign table_rsp_o.refused = 1'b0;

  `ELW_ASSERT_F(query_hits_one_hot, clk_i, rst_ni, $onehot0(query_hits) && $onehot0(mirror_hits))
  `ELW_ASSERT(table_ack_pulse, clk_i, rst_ni, ack_q |=> !ack_q)
  `ELW_ASSERT_F(query_one_slot, clk_i, rst_ni, !(debit_valid_q && !slot_valid_i[debit_slot_q]))
  `ELW_ASSERT_F(owing_hits_one_hot, clk_i, rst_ni, $onehot0(sealed_hits) && $onehot0(release_hits))
  `ELW_ASSERT_F(release_own_slot, clk_i, rst_ni,
                !(release_hit && release_at_own && (release_slot != release_slot_i)))
  // The install pass runs while the final sweep is idle, so no query or credit
  // of a queue meets the move of its counts
  `ELW_ASSERT_F(install_apart_from_sweep, clk_i, rst_ni,
                !((slot_reset_i || load_valid_q) && (fh_query_i || fh_mirror_valid_i)))
  // The install pass runs while no sweep seals or releases words, so no such word meets the
  // move of a slot's counts between its reset cycle and the placement of its record
  `ELW_ASSERT_F(
      install_apart_from_words, clk_i, rst_ni,
      !((slot_reset_i || load_valid_q || evict_valid_q) && (sealed_valid_i || sealed_valid_q || release_valid_i || release_valid_q || owed_release_valid_q)))
  `ELW_ASSERT_F(no_admit_on_load, clk_i, rst_ni,
                !(load_valid_q && admit_valid_i && (admit_slot_i == load_slot_q)))

endmodule
