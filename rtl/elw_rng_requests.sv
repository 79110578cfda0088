// Directed ranging request queue

module elw_rng_requests
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests written by the host, refused by the register block while full
    input  logic push_i,
    input  onu_t push_onu_i,
    output logic full_o,

    // Oldest unplanned request written before the build start, held for the
    // planner and then marked planned
    input  logic   build_start_i,
    output logic   candidate_valid_o,
    output onu_t   candidate_onu_o,
    input  logic   hold_i,
    input  logic   mark_i,
    input  frame_t mark_frame_i,

    // Map outcomes and restarts
    input logic        commit_valid_i,
    input map_commit_t commit_i,
    input logic        unmark_all_i,

    // Requeue reports
    output logic    requeue_valid_o,
    output onu_t    requeue_onu_o,
    output rframe_t requeue_frame_o,
    input  logic    requeue_ready_i
);

  `include "elw_assert.svh"

  localparam int unsigned DEPTH = RANGING_QUEUE_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    onu_t   onu;
    logic   planned;
    logic   report;
    frame_t frame;
  } request_t;

  request_t entry_q[DEPTH];
  request_t entry_d[DEPTH];
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] seen_q;
  logic [COUNT_W-1:0] seen_d;
  logic [INDEX_W-1:0] hold_index_q;

  // Commit pipeline
  logic commit_valid_q;
  map_commit_t commit_q;
  logic [DEPTH-1:0] match_q;
  logic match_valid_q;
  map_outcome_e match_outcome_q;

  // Oldest unplanned and lowest report
  logic [DEPTH-1:0] unplanned;
  logic [DEPTH-1:0] reports;
  logic candidate_found;
  logic [INDEX_W-1:0] candidate_index;
  logic report_found;
  logic [INDEX_W-1:0] report_index;
  logic remove;
  logic [INDEX_W-1:0] remove_index;
  logic [DEPTH-1:0] returned;
  logic push;
  logic [DEPTH-1:0] late_planned;

  // ---------------------------------------------------------------------------
  // Scan the marks
  // ---------------------------------------------------------------------------

  // Offer only the requests counted at the build start. A request written in
  // the same cycle as the build start or later waits for the next build.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      unplanned[i] = (COUNT_W'(i) < seen_q) && !entry_q[i].planned;
      reports[i] = (COUNT_W'(i) < count_q) && entry_q[i].report;
      late_planned[i] = (COUNT_W'(i) >= seen_q) && (COUNT_W'(i) < count_q) && entry_q[i].planned;
    end
  end

  always_comb begin
    candidate_found = 1'b0;
    candidate_index = '0;
    report_found = 1'b0;
    report_index = '0;
    remove_index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (unplanned[i]) begin
        candidate_found = 1'b1;
        candidate_index = INDEX_W'(i);
      end
      if (reports[i]) begin
        report_found = 1'b1;
        report_index = INDEX_W'(i);
      end
      if (match_q[i]) begin
        remove_index = INDEX_W'(i);
      end
    end
  end

  assign candidate_valid_o = candidate_found;
  assign candidate_onu_o = entry_q[candidate_index].onu;
  assign requeue_valid_o = report_found;
  assign requeue_onu_o = entry_q[report_index].onu;
  assign requeue_frame_o = entry_q[report_index].frame[RFRAME_W-1:0];
  assign full_o = (count_q == COUNT_W'(DEPTH));

  // ---------------------------------------------------------------------------
  // Match a committed frame against the marks a cycle after the commit
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_q <= '0;
      match_valid_q <= 1'b0;
      match_q <= '0;
      match_outcome_q <= COMMIT_NORMAL;
    end else begin
      commit_valid_q <= commit_valid_i && !unmark_all_i;
      commit_q <= commit_i;
      match_valid_q <= commit_valid_q && !unmark_all_i;
      match_outcome_q <= commit_q.outcome;
      for (int i = 0; i < DEPTH; i++) begin
        match_q[i] <= commit_valid_q && !unmark_all_i && (COUNT_W'(i) < count_q) &&
            entry_q[i].planned && (entry_q[i].frame == commit_q.frame);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next queue state
  // ---------------------------------------------------------------------------

  assign remove = match_valid_q && (match_outcome_q == COMMIT_NORMAL) && (match_q != '0);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      returned[i] = (match_valid_q && match_outcome_q != COMMIT_NORMAL && match_q[i]) ||
          (unmark_all_i && entry_q[i].planned && COUNT_W'(i) < count_q);
    end
  end
  assign push = push_i && !full_o;

  always_comb begin
    entry_d = entry_q;
    count_d = count_q;

    // Send the lowest report
    if (report_found && requeue_ready_i) begin
      entry_d[report_index].report = 1'b0;
    end

    // Return planned requests of a fallback or lost map, or all on a restart
    for (int i = 0; i < DEPTH; i++) begin
      if (returned[i]) begin
        entry_d[i].planned = 1'b0;
        entry_d[i].report  = 1'b1;
      end
    end

    // Mark the held request planned
    if (mark_i) begin
      entry_d[hold_index_q].planned = 1'b1;
      entry_d[hold_index_q].frame   = mark_frame_i;
    end

    // Close the gap of a request served by a normal map
    if (remove) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        if (INDEX_W'(i) >= remove_index) begin
          entry_d[i] = entry_d[i+1];
        end
      end
      count_d = count_d - 1'b1;
    end

    // Append a new request behind the others
    if (push) begin
      entry_d[count_d[INDEX_W-1:0]] = request_t'{
          onu: push_onu_i,
          planned: 1'b0,
          report: 1'b0,
          frame: '0
      };
      count_d = count_d + 1'b1;
    end
  end

  // Count the requests at the build start and follow the count down as
  // requests below it leave
  always_comb begin
    seen_d = seen_q;
    if (build_start_i) begin
      seen_d = count_q;
    end
    if (remove && (COUNT_W'(remove_index) < seen_d)) begin
      seen_d = seen_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      seen_q <= '0;
      hold_index_q <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      count_q <= count_d;
      seen_q  <= seen_d;
      for (int i = 0; i < DEPTH; i++) begin
        entry_q[i] <= entry_d[i];
      end

      // Follow the held request when a request below it leaves
      if (hold_i) begin
        hold_index_q <= candidate_index;
      end else if (remove && remove_index < hold_index_q) begin
        hold_index_q <= hold_index_q - 1'b1;
      end
    end
  end

  `ELW_ASSERT(no_request_while_full, clk_i, rst_ni, push_i |-> !full_o)
  `ELW_ASSERT(hold_with_candidate, clk_i, rst_ni, hold_i |-> candidate_valid_o)
  `ELW_ASSERT(mark_unplanned, clk_i, rst_ni, mark_i |-> !entry_q[hold_index_q].planned)
  `ELW_ASSERT(one_request_per_frame, clk_i, rst_ni, $onehot0(match_q))
  `ELW_ASSERT(seen_in_queue, clk_i, rst_ni, seen_q <= count_q)
  `ELW_ASSERT(hold_seen, clk_i, rst_ni, hold_i |-> (COUNT_W'(candidate_index) < seen_q))
  `ELW_ASSERT(no_late_plan, clk_i, rst_ni, late_planned == '0)

endmodule
