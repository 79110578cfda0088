// Periodic table commit checks

module elw_plc_check
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Commit sequencer
    input  logic           check_start_i,
    output logic           check_done_o,
    output commit_status_e check_status_o,
    output logic           check_active_o,

    // Shadow and active tables and the effective frame
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the drift margin, the ONU profiles, the profile heads and the frame phase take part
    input config_t        config_shadow_i,
    input onu_entry_t     onu_shadow_i    [    NUM_ONUS],
    input profile_entry_t profile_shadow_i[NUM_PROFILES],
    input onu_entry_t     onu_active_i    [    NUM_ONUS],
    input profile_entry_t profile_active_i[NUM_PROFILES],
    input frame_t         check_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Reads of both banks at one address
    output logic            read_req_o,
    output entry_index_t    read_addr_o,
    input  logic            read_grant_i,
    input  periodic_entry_t read_data_i,
    input  periodic_entry_t active_data_i,

    // Fixed entry lengths to the service check
    output logic   fixed_valid_o,
    input  logic   fixed_ready_i,
    output queue_t fixed_queue_o,
    output len_t   fixed_length_o,
    output logic   fixed_done_o,

    // Used entries of the shadow table, final once the lengths are done
    output logic [ENTRY_W:0] used_count_o,

    // Words a service frame loses to periodic footprints and frame ends, final once done
    output logic [RESERVE_W-1:0] reserve_o
);

  `include "elw_assert.svh"

  localparam int unsigned ENTRY_COUNT_W = ENTRY_W + 1;
  localparam logic [ENTRY_COUNT_W-1:0] ENTRY_COUNT = ENTRY_COUNT_W'(PERIODIC_ENTRIES);
  localparam logic [POS_W-1:0] FRAME_WORDS = POS_W'(WORDS_PER_FRAME);

  // The walk issues a read only while the length queue has room for every read in flight
  localparam int unsigned FIXED_DEPTH = 4;
  localparam int unsigned FIXED_LEVEL_W = $clog2(FIXED_DEPTH + 1);

  typedef enum logic [2:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_PAIRS,
    CHECK_DRAIN,
    CHECK_DONE
  } check_state_e;

  typedef enum logic [1:0] {
    ROLE_WALK,
    ROLE_FIRST,
    ROLE_SECOND
  } read_role_e;

  check_state_e state_q;
  commit_status_e status_q;
  logic done_q;

  // Shadow and active costs and the phases of E and E - 1
  logic [POS_W-1:0] margin_q;
  logic [POS_W-1:0] pre_q[NUM_PROFILES];
  logic [POS_W-1:0] overhead_q[NUM_PROFILES];
  logic [POS_W-1:0] overhead_max_q;
  logic [POS_W-1:0] overhead_largest;
  logic [POS_W-1:0] charge_q[NUM_PROFILES];
  logic [POS_W-1:0] rest_q[NUM_PROFILES];
  logic [POS_W-1:0] pre_active_q[NUM_PROFILES];
  logic [PHASE_W-1:0] new_phase_q;
  logic [PHASE_W-1:0] old_phase_q;

  // Read issue
  logic [ENTRY_COUNT_W-1:0] issue_addr_q;
  logic [ENTRY_COUNT_W-1:0] first_addr_q;
  logic issue_first_q;
  logic [ENTRY_COUNT_W-1:0] used_count_q;
  logic [ENTRY_COUNT_W-1:0] active_span_q;
  logic [ENTRY_COUNT_W-1:0] pair_count_q;
  logic issue_valid;
  read_role_e issue_role;
  entry_index_t issue_index;
  logic issue_done;

  // Read pipeline
  logic read_valid_q;
  read_role_e read_role_q;
  entry_index_t read_index_q;
  logic lookup_valid_q;
  read_role_e lookup_role_q;
  entry_index_t lookup_index_q;
  periodic_entry_t lookup_entry_q;
  logic [POS_W-1:0] lookup_pre_q;
  logic [POS_W-1:0] lookup_rest_q;
  logic [POS_W-1:0] lookup_charge_q;
  logic foot_valid_q;
  read_role_e foot_role_q;
  entry_index_t foot_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The ONU is spent on the footprint one stage earlier
  periodic_entry_t foot_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic foot_used_q;
  logic [POS_W-1:0] foot_start_q;
  logic [POS_W-1:0] foot_end_q;
  logic [POS_W-1:0] foot_start_next_q;
  logic [POS_W-1:0] foot_end_next_q;
  logic [POS_W-1:0] foot_cost_q;
  logic [POS_W-1:0] foot_overshoot;
  logic [POS_W-1:0] foot_lead_q;
  logic pipe_empty;

  // Active entry read beside each shadow entry
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue and ONU play no part in the footprint of an active entry
  periodic_entry_t old_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_W-1:0] old_pre_q;
  logic old_used_q;
  logic old_occurs_q;
  logic [POS_W-1:0] old_start_q;
  logic [POS_W-1:0] old_end_q;

  // Held first entry of a pair
  entry_index_t held_index_q;
  logic [PHASE_W-1:0] held_phase_q;
  logic [PERIOD_LOG2_W-1:0] held_log2_q;
  logic [POS_W-1:0] held_start_q;
  logic [POS_W-1:0] held_end_q;
  logic held_occurs_q;
  logic [POS_W-1:0] held_start_next_q;
  logic [POS_W-1:0] held_end_next_q;

  // Frame reserve
  logic [RESERVE_W-1:0] frame_sum_q;
  logic [RESERVE_W-1:0] frame_max_q;
  logic [POS_W-1:0] overshoot_max_q;
  logic [POS_W-1:0] lead_max_q;
  logic [RESERVE_W-1:0] ends_q;
  logic [RESERVE_W-1:0] reserve_q;

  // Findings
  logic seen_unused_q;
  logic have_offset_q;
  word_t last_offset_q;
  logic order_fail_q;
  logic overlap_fail_q;
  logic tail_fail_q;

  // Fixed entry lengths
  logic fixed_push;
  logic fixed_push_ready;
  logic [FIXED_LEVEL_W-1:0] fixed_level;
  logic fixed_room;
  logic walk_done_q;

  // Test a frame against an entry's period and phase
  function automatic logic occurs_in(input logic [PHASE_W-1:0] phase,
                                     input logic [PERIOD_LOG2_W-1:0] period_log2,
                                     input logic [PHASE_W-1:0] frame_low);
    logic [PHASE_W-1:0] mask;
    mask = ~({PHASE_W{1'b1}} << period_log2);
    return ((phase ^ frame_low) & mask) == '0;
  endfunction

  // Test two entries for a common frame, the second shifted by a frame
  function automatic logic share_frame(
      input logic [PHASE_W-1:0] first_phase, input logic [PERIOD_LOG2_W-1:0] first_log2,
      input logic [PHASE_W-1:0] second_phase, input logic [PERIOD_LOG2_W-1:0] second_log2,
      input logic shift);
    logic [PERIOD_LOG2_W-1:0] shorter;
    logic [PHASE_W-1:0] mask;
    shorter = (first_log2 < second_log2) ? first_log2 : second_log2;
    mask = ~({PHASE_W{1'b1}} << shorter);
    return (((first_phase + PHASE_W'(shift)) ^ second_phase) & mask) == '0;
  endfunction

  // Pick the largest ovh from the registered ones, because the sums and the compare of all four
  // profiles do not fit one core cycle
  always_comb begin
    overhead_largest = '0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (overhead_q[p] > overhead_largest) begin
        overhead_largest = overhead_q[p];
      end
    end
  end

  // Register the costs of both tables and the phases of E and E - 1
  always_ff @(posedge clk_i) begin
    margin_q <= POS_W'(config_shadow_i.drift_margin);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      pre_q[p] <= POS_W'(config_shadow_i.drift_margin) + POS_W'(profile_shadow_i[p].guard) +
          POS_W'(profile_shadow_i[p].preamble) + POS_W'(profile_shadow_i[p].delimiter);
      rest_q[p] <= FRAME_WORDS - pre_q[p];
      pre_active_q[p] <= POS_W'(config_shadow_i.drift_margin) + POS_W'(profile_active_i[p].guard) +
          POS_W'(profile_active_i[p].preamble) + POS_W'(profile_active_i[p].delimiter);
      overhead_q[p] <= pre_q[p] + margin_q;
      charge_q[p] <= overhead_q[p] + overhead_max_q;
    end
    overhead_max_q <= overhead_largest;
    new_phase_q <= check_frame_i[PHASE_W-1:0];
    old_phase_q <= check_frame_i[PHASE_W-1:0] - 1'b1;
  end

  // Choose the next read
  always_comb begin
    issue_valid = 1'b0;
    issue_role  = ROLE_WALK;
    issue_index = entry_index_t'(issue_addr_q);
    issue_done  = 1'b0;
    unique case (state_q)
      CHECK_WALK: begin
        issue_valid = (issue_addr_q < ENTRY_COUNT) && fixed_room;
      end
      CHECK_PAIRS: begin
        issue_valid = !overlap_fail_q;
        if (issue_first_q) begin
          issue_role  = ROLE_FIRST;
          issue_index = entry_index_t'(first_addr_q);
        end else begin
          issue_role = ROLE_SECOND;
        end
      end
      default: begin
      end
    endcase
    issue_done = issue_valid && read_grant_i && (issue_role == ROLE_SECOND) &&
        (issue_addr_q == pair_count_q - 1'b1) && (first_addr_q == used_count_q - 1'b1);
  end

  assign read_req_o  = issue_valid;
  assign read_addr_o = issue_index;
  assign pipe_empty  = !read_valid_q && !lookup_valid_q && !foot_valid_q;

  // Step the check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CHECK_IDLE;
      status_q <= COMMIT_OK;
      done_q <= 1'b1;
      issue_addr_q <= '0;
      first_addr_q <= '0;
      issue_first_q <= 1'b0;
      pair_count_q <= '0;
    end else begin
      unique case (state_q)
        CHECK_IDLE: begin
        end
        CHECK_WALK: begin
          if (issue_valid && read_grant_i) begin
            issue_addr_q <= issue_addr_q + 1'b1;
          end
          if ((issue_addr_q == ENTRY_COUNT) && pipe_empty) begin
            issue_addr_q  <= '0;
            first_addr_q  <= '0;
            issue_first_q <= 1'b1;
            pair_count_q  <= (active_span_q > used_count_q) ? active_span_q : used_count_q;
            if (order_fail_q || (used_count_q == '0)) begin
              state_q <= CHECK_DRAIN;
            end else begin
              state_q <= CHECK_PAIRS;
            end
          end
        end
        CHECK_PAIRS: begin
          if (overlap_fail_q) begin
            state_q <= CHECK_DRAIN;
          end else if (issue_valid && read_grant_i) begin
            if (issue_first_q) begin
              issue_first_q <= 1'b0;
              issue_addr_q  <= '0;
            end else if (issue_addr_q == pair_count_q - 1'b1) begin
              issue_first_q <= 1'b1;
              first_addr_q  <= first_addr_q + 1'b1;
            end else begin
              issue_addr_q <= issue_addr_q + 1'b1;
            end
            if (issue_done) begin
              state_q <= CHECK_DRAIN;
            end
          end
        end
        CHECK_DRAIN: begin
          if (pipe_empty) begin
            state_q <= CHECK_DONE;
          end
        end
        CHECK_DONE: begin
          state_q <= CHECK_IDLE;
          done_q  <= 1'b1;
          if (order_fail_q) begin
            status_q <= COMMIT_PERIODIC_ORDER;
          end else if (overlap_fail_q) begin
            status_q <= COMMIT_PERIODIC_OVERLAP;
          end else if (tail_fail_q) begin
            status_q <= COMMIT_CARRIED_TAIL;
          end else begin
            status_q <= COMMIT_OK;
          end
        end
        default: begin
          state_q <= CHECK_IDLE;
        end
      endcase

      if (check_start_i) begin
        state_q <= CHECK_WALK;
        done_q <= 1'b0;
        issue_addr_q <= '0;
        first_addr_q <= '0;
        issue_first_q <= 1'b0;
      end
    end
  end

  assign check_done_o   = done_q;
  assign check_status_o = status_q;
  assign check_active_o = (state_q != CHECK_IDLE);

  // Track granted reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      lookup_valid_q <= 1'b0;
      foot_valid_q   <= 1'b0;
    end else begin
      read_valid_q   <= issue_valid && read_grant_i && !check_start_i;
      lookup_valid_q <= read_valid_q && !check_start_i;
      foot_valid_q   <= lookup_valid_q && !check_start_i;
    end
  end

  // Look up the profiles. The frame remainder is kept per profile, so the RAM word only selects.
  always_ff @(posedge clk_i) begin
    read_role_q <= issue_role;
    read_index_q <= issue_index;
    lookup_role_q <= read_role_q;
    lookup_index_q <= read_index_q;
    lookup_entry_q <= read_data_i;
    lookup_pre_q <= pre_q[onu_shadow_i[read_data_i.onu].profile];
    lookup_rest_q <= rest_q[onu_shadow_i[read_data_i.onu].profile];
    lookup_charge_q <= charge_q[onu_shadow_i[read_data_i.onu].profile];
    old_entry_q <= active_data_i;
    old_pre_q <= pre_active_q[onu_active_i[active_data_i.onu].profile];
  end

  // Work out the footprint, a start below zero reaching into the frame before
  always_ff @(posedge clk_i) begin
    foot_role_q <= lookup_role_q;
    foot_index_q <= lookup_index_q;
    foot_entry_q <= lookup_entry_q;
    foot_used_q <= (lookup_entry_q.kind == PERIODIC_FIXED) ||
        (lookup_entry_q.kind == PERIODIC_FRONTHAUL);
    foot_start_q <= (POS_W'(lookup_entry_q.offset) > lookup_pre_q) ?
        POS_W'(lookup_entry_q.offset) - lookup_pre_q : '0;
    foot_start_next_q <= POS_W'(lookup_entry_q.offset) + lookup_rest_q;
    foot_end_q <= POS_W'(lookup_entry_q.offset) + POS_W'(lookup_entry_q.length) + margin_q;
    foot_end_next_q <= POS_W'(lookup_entry_q.offset) + POS_W'(lookup_entry_q.length) +
        (margin_q + FRAME_WORDS);
    foot_cost_q <= POS_W'(lookup_entry_q.length) + lookup_charge_q;
    foot_lead_q <= (lookup_pre_q > POS_W'(lookup_entry_q.offset)) ?
        lookup_pre_q - POS_W'(lookup_entry_q.offset) : '0;
  end

  // Measure how far the footprint runs past the frame end
  assign foot_overshoot = (foot_end_q > FRAME_WORDS) ? foot_end_q - FRAME_WORDS : '0;

  // Work out the active footprint in E - 1. A start below zero counts as zero, since no new
  // footprint reaches below word 0 of E - 1.
  always_ff @(posedge clk_i) begin
    old_used_q <= (old_entry_q.kind == PERIODIC_FIXED) || (old_entry_q.kind == PERIODIC_FRONTHAUL);
    old_occurs_q <= occurs_in(old_entry_q.phase, old_entry_q.period_log2, old_phase_q);
    old_start_q <= (POS_W'(old_entry_q.offset) > old_pre_q) ?
        POS_W'(old_entry_q.offset) - old_pre_q : '0;
    old_end_q <= POS_W'(old_entry_q.offset) + POS_W'(old_entry_q.length) + margin_q;
  end

  // Queue the length of every fixed entry the walk reads
  assign fixed_push = foot_valid_q && (foot_role_q == ROLE_WALK) &&
      (foot_entry_q.kind == PERIODIC_FIXED);
  assign fixed_room = (FIXED_LEVEL_W + 2)'(fixed_level) + (FIXED_LEVEL_W + 2)'(read_valid_q) +
      (FIXED_LEVEL_W + 2)'(lookup_valid_q) + (FIXED_LEVEL_W + 2)'(foot_valid_q) <
      (FIXED_LEVEL_W + 2)'(FIXED_DEPTH);

  elw_fifo_sync #(
      .WIDTH(QUEUE_W + LEN_W),
      .DEPTH(FIXED_DEPTH)
  ) u_fixed_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (check_start_i),
      .wr_valid_i(fixed_push),
      .wr_ready_o(fixed_push_ready),
      .wr_data_i ({foot_entry_q.queue, foot_entry_q.length}),
      .rd_valid_o(fixed_valid_o),
      .rd_ready_i(fixed_ready_i),
      .rd_data_o ({fixed_queue_o, fixed_length_o}),
      .level_o   (fixed_level)
  );

  // Mark the stream done once the walk has ended and its lengths have left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_done_q <= 1'b1;
    end else if (check_start_i) begin
      walk_done_q <= 1'b0;
    end else if ((state_q != CHECK_IDLE) && (state_q != CHECK_WALK)) begin
      walk_done_q <= 1'b1;
    end
  end

  assign fixed_done_o = walk_done_q && !fixed_valid_o;
  assign used_count_o = used_count_q;

  // Compare and record findings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_unused_q <= 1'b0;
      have_offset_q <= 1'b0;
      last_offset_q <= '0;
      used_count_q <= '0;
      active_span_q <= '0;
      order_fail_q <= 1'b0;
      overlap_fail_q <= 1'b0;
      tail_fail_q <= 1'b0;
      held_index_q <= '0;
      held_phase_q <= '0;
      held_log2_q <= '0;
      held_start_q <= '0;
      held_end_q <= '0;
      held_occurs_q <= 1'b0;
      held_start_next_q <= '0;
      held_end_next_q <= '0;
    end else if (check_start_i) begin
      seen_unused_q <= 1'b0;
      have_offset_q <= 1'b0;
      last_offset_q <= '0;
      used_count_q <= '0;
      active_span_q <= '0;
      order_fail_q <= 1'b0;
      overlap_fail_q <= 1'b0;
      tail_fail_q <= 1'b0;
    end else begin
      if (foot_valid_q) begin
        unique case (foot_role_q)
          ROLE_WALK: begin
            if (old_used_q) begin
              active_span_q <= ENTRY_COUNT_W'(foot_index_q) + 1'b1;
            end
            if (foot_used_q) begin
              used_count_q  <= used_count_q + 1'b1;
              have_offset_q <= 1'b1;
              last_offset_q <= foot_entry_q.offset;
              if (seen_unused_q || (have_offset_q && (foot_entry_q.offset < last_offset_q))) begin
                order_fail_q <= 1'b1;
              end
            end else begin
              seen_unused_q <= 1'b1;
            end
          end
          ROLE_FIRST: begin
            held_index_q <= foot_index_q;
            held_phase_q <= foot_entry_q.phase;
            held_log2_q <= foot_entry_q.period_log2;
            held_start_q <= foot_start_q;
            held_end_q <= foot_end_q;
            held_occurs_q <= occurs_in(foot_entry_q.phase, foot_entry_q.period_log2, new_phase_q);
            held_start_next_q <= foot_start_next_q;
            held_end_next_q <= foot_end_next_q;
          end
          ROLE_SECOND: begin
            if (foot_used_q && (held_index_q != foot_index_q) && share_frame(
                    held_phase_q, held_log2_q, foot_entry_q.phase, foot_entry_q.period_log2, 1'b0
                ) && (held_start_q < foot_end_q) && (foot_start_q < held_end_q)) begin
              overlap_fail_q <= 1'b1;
            end
            if (foot_used_q && share_frame(
                    held_phase_q, held_log2_q, foot_entry_q.phase, foot_entry_q.period_log2, 1'b1
                ) && (held_start_q < foot_end_next_q) && (foot_start_next_q < held_end_q)) begin
              overlap_fail_q <= 1'b1;
            end

            // Compare the held new entry of E, moved up one frame, with the old entry of E - 1
            if (held_occurs_q && old_used_q && old_occurs_q && (old_start_q < held_end_next_q) &&
                (held_start_next_q < old_end_q)) begin
              tail_fail_q <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame reserve
  // ---------------------------------------------------------------------------

  // Sum, for each first entry A, the costs of the entries B that occur in every frame of A. B
  // shares a frame with A and has no longer period, and A itself is one of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_sum_q <= '0;
      frame_max_q <= '0;
      overshoot_max_q <= '0;
      lead_max_q <= '0;
    end else if (check_start_i) begin
      frame_sum_q <= '0;
      frame_max_q <= '0;
      overshoot_max_q <= '0;
      lead_max_q <= '0;
    end else begin
      if (frame_sum_q > frame_max_q) begin
        frame_max_q <= frame_sum_q;
      end

      if (foot_valid_q && (foot_role_q == ROLE_WALK) && foot_used_q) begin
        if (foot_overshoot > overshoot_max_q) overshoot_max_q <= foot_overshoot;
        if (foot_lead_q > lead_max_q) lead_max_q <= foot_lead_q;
      end

      if (foot_valid_q && (foot_role_q == ROLE_FIRST)) begin
        frame_sum_q <= '0;
      end

      if (foot_valid_q && (foot_role_q == ROLE_SECOND) && foot_used_q &&
          (foot_entry_q.period_log2 <= held_log2_q) && share_frame(
              held_phase_q, held_log2_q, foot_entry_q.phase, foot_entry_q.period_log2, 1'b0
          )) begin
        frame_sum_q <= frame_sum_q + RESERVE_W'(foot_cost_q);
      end
    end
  end

  // Add the carried tail, at least MAX_SPAN, and the longest lead into the frame before
  always_ff @(posedge clk_i) begin
    ends_q <= ((overshoot_max_q > POS_W'(MAX_SPAN)) ? RESERVE_W'(overshoot_max_q) :
        RESERVE_W'(MAX_SPAN)) + RESERVE_W'(lead_max_q);
    reserve_q <= frame_max_q + ends_q;
  end

  assign reserve_o = reserve_q;

  // Check sequencing
  `ELW_ASSERT_F(done_when_idle, clk_i, rst_ni, (state_q == CHECK_IDLE) == done_q)
  `ELW_ASSERT_F(pairs_within_used, clk_i, rst_ni,
                (state_q != CHECK_PAIRS) || (first_addr_q < used_count_q))
  `ELW_ASSERT_F(seconds_within_span, clk_i, rst_ni,
                (state_q != CHECK_PAIRS) || (issue_addr_q < pair_count_q))
  `ELW_ASSERT_F(status_settled, clk_i, rst_ni, !done_q || (status_q != COMMIT_PENDING))
  `ELW_ASSERT(done_drops_after_start, clk_i, rst_ni, check_start_i |=> !check_done_o)
  `ELW_ASSERT_F(fixed_push_kept, clk_i, rst_ni, !fixed_push || fixed_push_ready)
  `ELW_ASSERT(fixed_done_after_start, clk_i, rst_ni, check_start_i |=> !fixed_done_o)
  `ELW_ASSERT_F(frame_sum_within_max, clk_i, rst_ni,
                (state_q != CHECK_DONE) || (frame_sum_q <= frame_max_q))

endmodule
