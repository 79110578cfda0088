// Quiet window planner

module elw_rng_window
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic                       discovery_enable_i,
    input logic        [         7:0] discovery_period_i,
    input word_t                      discovery_offset_i,
    input window_len_t                discovery_length_i,
    input word_t                      ranging_offset_i,
    input len_t                       ranging_length_i,
    input logic        [         2:0] max_deferral_i,
    input logic        [MARGIN_W-1:0] drift_margin_i,
    input logic                       timeline_restart_i,

    // Accepted commit and the fronthaul entries of the channel
    input  logic      commit_accepted_i,
    input  frame_t    commit_frame_i,
    input  logic      commit_swap_i,
    input  logic      fh_entry_valid_i,
    input  logic      fh_commit_valid_i,
    input  fh_entry_t fh_entry_i,
    output logic      plan_committed_o,

    // ONUs with a fronthaul entry in the active entries, valid while no swap stream is owed
    output logic                fh_onus_valid_o,
    output logic [NUM_ONUS-1:0] fh_onus_o,

    // Build of frame T
    input  logic          plan_start_i,
    input  frame_t        plan_frame_i,
    output logic          slices_done_o,
    output frame_slices_t slices_prev_o,
    output frame_slices_t slices_this_o,
    output frame_slices_t slices_next_o,

    // Directed ranging requests
    input  logic   request_valid_i,
    input  onu_t   request_onu_i,
    output logic   request_hold_o,
    output logic   request_mark_o,
    output frame_t request_frame_o,
    output logic   forget_o,

    // Plans, events and counters
    output logic                window_plan_valid_o,
    output window_plan_t        window_plan_o,
    output logic                event_valid_o,
    output event_t              event_o,
    input  logic                event_ready_i,
    output logic         [15:0] deferred_count_o,
    output logic         [15:0] forced_count_o
);

  `include "elw_assert.svh"

  localparam int unsigned ENTRIES = PLAN_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned PLAN_SETTLE = 3;
  localparam int unsigned SETTLE_W = $clog2(PLAN_SETTLE + 1);
  localparam int unsigned POSITION_W = 21;
  localparam int unsigned SPAN_W = WINDOW_LEN_W + 1;
  localparam logic [SPAN_W-1:0] FRAME_WORDS = SPAN_W'(WORDS_PER_FRAME);
  localparam logic [SPAN_W-1:0] TWO_FRAME_WORDS = SPAN_W'(2 * WORDS_PER_FRAME);
  localparam logic signed [POSITION_W-1:0] LOOKBACK_WORDS = POSITION_W'(2 * WORDS_PER_FRAME);

  typedef enum logic [3:0] {
    PLAN_IDLE,
    PLAN_SETTLE_WAIT,
    PLAN_CHOOSE,
    PLAN_WAITING,
    PLAN_WINDOW,
    PLAN_CHECK,
    PLAN_DECIDE,
    PLAN_WRITE
  } plan_state_e;

  typedef struct packed {
    frame_t frame;
    frame_slices_t slices;
  } stored_slices_t;

  // Slice table
  logic [ENTRIES-1:0] valid_q;
  logic read;
  logic [INDEX_W-1:0] read_index;
  stored_slices_t read_data;
  stored_slices_t capture_q;
  logic [2:0] read_step_q;
  logic [2:0] read_valid_q;
  logic [2:0] capture_valid_q;
  logic write;
  logic [INDEX_W-1:0] write_index;
  stored_slices_t write_data;

  // Build frames
  frame_t frame_q;
  frame_t frame_prev_q;
  frame_t frame_next_q;
  frame_t expected_frame;
  logic built_q;
  frame_t next_build_q;
  logic fresh;
  logic swap_owed;
  logic committed_ready;
  frame_t commit_distance;

  // Planning state
  plan_state_e state_q;
  frame_t planned_q;
  logic committed_q;
  logic [SETTLE_W-1:0] settle_q;
  logic discovery_enable_q;
  logic armed_q;
  frame_t next_discovery_q;
  logic [2:0] deferrals_q;
  logic has_last_q;
  frame_t last_end_frame_q;
  word_t last_end_word_q;
  frame_t discovery_distance_q;
  frame_t end_distance_q;

  // Candidate
  logic candidate_discovery_q;
  onu_t candidate_onu_q;
  word_t candidate_start_q;
  window_len_t candidate_length_q;
  word_t tail_q;
  logic signed [POSITION_W-1:0] window_low_q;
  logic signed [POSITION_W-1:0] window_high_q;
  logic [SPAN_W-1:0] window_end_q;
  logic check_start_q;
  logic check_done;
  logic check_meet;
  logic meet_q;
  logic discovery_due;
  logic ending_here;
  logic before_end;
  logic last_directed_q;
  logic too_close;

  // Slice writes
  frame_t write_frame_q;
  logic write_first_q;
  logic [SPAN_W-1:0] remaining_q;
  logic more_q;
  word_t slice_end;

  // ---------------------------------------------------------------------------
  // Slice table, indexed by the low frame bits and tagged with the frame
  // ---------------------------------------------------------------------------

  elw_ram_1r1w #(
      .WIDTH($bits(stored_slices_t)),
      .DEPTH(ENTRIES)
  ) u_slices (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read),
      .raddr_i(read_index),
      .rdata_o(read_data),
      .write_i(write),
      .waddr_i(write_index),
      .wdata_i(write_data)
  );

  // Read T - 1, T and T + 1 in three cycles from the build start
  assign fresh = !built_q || (plan_frame_i != next_build_q);

  always_comb begin
    read = 1'b0;
    read_index = frame_q[INDEX_W-1:0];
    if (plan_start_i) begin
      read = 1'b1;
      read_index = plan_frame_i[INDEX_W-1:0] - 1'b1;
    end else if (read_step_q[0]) begin
      read = 1'b1;
      read_index = frame_q[INDEX_W-1:0];
    end else if (read_step_q[1]) begin
      read = 1'b1;
      read_index = frame_q[INDEX_W-1:0] + 1'b1;
    end
  end

  always_comb begin
    expected_frame = frame_next_q;
    if (capture_valid_q[0]) begin
      expected_frame = frame_prev_q;
    end else if (capture_valid_q[1]) begin
      expected_frame = frame_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_step_q <= '0;
      read_valid_q <= '0;
      capture_valid_q <= '0;
      slices_done_o <= 1'b0;
      built_q <= 1'b0;
      next_build_q <= '0;
      slices_prev_o <= '0;
      slices_this_o <= '0;
      slices_next_o <= '0;
    end else begin
      read_step_q <= {read_step_q[1:0], plan_start_i};
      if (plan_start_i) begin
        read_valid_q[0] <= valid_q[read_index] && !fresh;
        built_q <= 1'b1;
      end
      if (read_step_q[0]) begin
        read_valid_q[1] <= valid_q[read_index];
      end
      if (read_step_q[1]) begin
        read_valid_q[2] <= valid_q[read_index];
      end
      capture_valid_q <= read_step_q;
      slices_done_o   <= capture_valid_q[2];

      // Keep a slice only when its tag names the frame read
      if (capture_valid_q[0]) begin
        slices_prev_o <= (read_valid_q[0] && capture_q.frame == expected_frame) ?
            capture_q.slices : '0;
      end
      if (capture_valid_q[1]) begin
        slices_this_o <= (read_valid_q[1] && capture_q.frame == expected_frame) ?
            capture_q.slices : '0;
      end
      if (capture_valid_q[2]) begin
        slices_next_o <= (read_valid_q[2] && capture_q.frame == expected_frame) ?
            capture_q.slices : '0;
      end
      if (read_step_q[0]) begin
        next_build_q <= frame_q + 1'b1;
      end
      if (timeline_restart_i) begin
        built_q <= 1'b0;
      end
    end
  end

  // Hold each read word a cycle before its tag is compared
  always_ff @(posedge clk_i) begin
    if (plan_start_i) begin
      frame_q <= plan_frame_i;
    end
    if (read_step_q[0]) begin
      frame_prev_q <= frame_q - 1'b1;
      frame_next_q <= frame_q + 1'b1;
    end
    capture_q <= read_data;
  end

  // ---------------------------------------------------------------------------
  // Candidate for frame P = T + 16
  // ---------------------------------------------------------------------------

  assign discovery_due = discovery_enable_i && (armed_q || !discovery_distance_q[FRAME_W-1]);
  assign ending_here = has_last_q && (end_distance_q == '0);
  assign before_end = has_last_q && (end_distance_q[FRAME_W-1] ||
      ((end_distance_q == '0) && (candidate_start_q < last_end_word_q)));

  // Keep free frames between a directed window and its neighbours
  assign too_close = has_last_q && (last_directed_q || !candidate_discovery_q) &&
      (end_distance_q[FRAME_W-1] || (end_distance_q < frame_t'(WINDOW_SPACING)));

  // Plan P on the committed bank when P is at or after the accepted E
  assign commit_distance = plan_frame_i + frame_t'(BOOKING_HORIZON) - commit_frame_i;
  assign plan_committed_o = committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PLAN_IDLE;
      planned_q <= '0;
      committed_q <= 1'b0;
      settle_q <= '0;
      discovery_enable_q <= 1'b0;
      armed_q <= 1'b1;
      next_discovery_q <= '0;
      deferrals_q <= '0;
      has_last_q <= 1'b0;
      last_end_frame_q <= '0;
      last_end_word_q <= '0;
      last_directed_q <= 1'b0;
      check_start_q <= 1'b0;
      meet_q <= 1'b0;
      discovery_distance_q <= '0;
      end_distance_q <= '0;
      candidate_discovery_q <= 1'b0;
      candidate_onu_q <= '0;
      candidate_start_q <= '0;
      candidate_length_q <= '0;
      tail_q <= '0;
      window_low_q <= '0;
      window_high_q <= '0;
      window_end_q <= '0;
      valid_q <= '0;
      request_hold_o <= 1'b0;
      request_mark_o <= 1'b0;
      request_frame_o <= '0;
      forget_o <= 1'b0;
      event_valid_o <= 1'b0;
      event_o <= '0;
      deferred_count_o <= '0;
      forced_count_o <= '0;
      window_plan_valid_o <= 1'b0;
      window_plan_o <= '0;
      write_frame_q <= '0;
      write_first_q <= 1'b0;
      remaining_q <= '0;
      more_q <= 1'b0;
    end else begin
      discovery_enable_q <= discovery_enable_i;
      check_start_q <= 1'b0;
      if (!commit_accepted_i) begin
        committed_q <= 1'b0;
      end
      request_hold_o <= 1'b0;
      request_mark_o <= 1'b0;
      forget_o <= 1'b0;
      window_plan_valid_o <= 1'b0;
      if (event_valid_o && event_ready_i) begin
        event_valid_o <= 1'b0;
      end

      // Measure the planned frame against the discovery frame and the last end
      discovery_distance_q <= planned_q - next_discovery_q;
      end_distance_q <= planned_q - last_end_frame_q;

      unique case (state_q)
        // Forget every plan when the build count starts again
        PLAN_IDLE: begin
          if (plan_start_i) begin
            planned_q <= plan_frame_i + frame_t'(BOOKING_HORIZON);
            committed_q <= commit_accepted_i && !commit_distance[FRAME_W-1];
            settle_q <= '0;
            state_q <= PLAN_SETTLE_WAIT;
            if (fresh) begin
              valid_q <= '0;
              armed_q <= 1'b1;
              deferrals_q <= '0;
              has_last_q <= 1'b0;
              forget_o <= 1'b1;
            end
          end
        end

        // Wait until the distances and the registers of the chosen bank have
        // settled, and until the entries of that bank have been streamed. A
        // swap at this tick owes its stream until the last beat, and an
        // accepted commit owes the committed entries in the same way.
        PLAN_SETTLE_WAIT: begin
          if (settle_q != SETTLE_W'(PLAN_SETTLE)) begin
            settle_q <= settle_q + 1'b1;
          end else if (!swap_owed && (!committed_q || committed_ready)) begin
            state_q <= PLAN_CHOOSE;
          end
        end

        PLAN_CHOOSE: begin
          candidate_onu_q <= '0;
          candidate_discovery_q <= 1'b0;
          tail_q <= ending_here ? last_end_word_q : '0;
          state_q <= PLAN_WAITING;
          if (discovery_due) begin
            candidate_discovery_q <= 1'b1;
            candidate_start_q <= discovery_offset_i;
            candidate_length_q <= discovery_length_i;
            if (discovery_length_i == '0) begin
              state_q <= PLAN_IDLE;
            end
          end else if (request_valid_i && ranging_length_i != '0) begin
            candidate_onu_q <= request_onu_i;
            candidate_start_q <= ranging_offset_i;
            candidate_length_q <= WINDOW_LEN_W'(ranging_length_i);
            request_hold_o <= 1'b1;
          end else begin
            state_q <= PLAN_IDLE;
          end
        end

        // Wait without deferring while the last window has not ended
        PLAN_WAITING: begin
          window_low_q <= $signed(POSITION_W'(candidate_start_q)) + LOOKBACK_WORDS;
          window_end_q <= SPAN_W'(candidate_start_q) + SPAN_W'(candidate_length_q);
          state_q <= (before_end || too_close) ? PLAN_IDLE : PLAN_WINDOW;
        end

        PLAN_WINDOW: begin
          window_high_q <= $signed(POSITION_W'(window_end_q)) + LOOKBACK_WORDS;
          check_start_q <= 1'b1;
          state_q <= PLAN_CHECK;
        end

        PLAN_CHECK: begin
          if (check_done) begin
            meet_q  <= check_meet;
            state_q <= PLAN_DECIDE;
          end
        end

        // Defer while deferrals remain, otherwise plan, forced when it meets
        PLAN_DECIDE: begin
          event_o <= event_t'{
              valid: 1'b1,
              event_type: (deferrals_q < max_deferral_i) ? EVT_WINDOW_DEFERRED : EVT_WINDOW_FORCED,
              id: EVENT_ID_W'(CHANNEL),
              frame: planned_q[RFRAME_W-1:0],
              data: '0
          };
          if (meet_q && (deferrals_q < max_deferral_i)) begin
            deferrals_q   <= deferrals_q + 1'b1;
            event_valid_o <= 1'b1;
            if (deferred_count_o != '1) begin
              deferred_count_o <= deferred_count_o + 1'b1;
            end
            state_q <= PLAN_IDLE;
          end else begin
            deferrals_q <= '0;
            if (meet_q) begin
              event_valid_o <= 1'b1;
              if (forced_count_o != '1) begin
                forced_count_o <= forced_count_o + 1'b1;
              end
            end
            if (candidate_discovery_q) begin
              armed_q <= 1'b0;
              next_discovery_q <= planned_q +
                  ((discovery_period_i == '0) ? frame_t'(1) : frame_t'(discovery_period_i));
            end else begin
              request_mark_o  <= 1'b1;
              request_frame_o <= planned_q;
            end
            write_frame_q <= planned_q;
            write_first_q <= 1'b1;
            remaining_q <= window_end_q;
            more_q <= window_end_q > FRAME_WORDS;
            state_q <= PLAN_WRITE;
          end
        end

        // Write and broadcast the slices of each frame the window covers
        PLAN_WRITE: begin
          valid_q[write_index] <= 1'b1;
          window_plan_valid_o <= 1'b1;
          window_plan_o <= window_plan_t'{frame: write_frame_q, slices: write_data.slices};
          write_frame_q <= write_frame_q + 1'b1;
          write_first_q <= 1'b0;
          remaining_q <= remaining_q - FRAME_WORDS;
          more_q <= remaining_q > TWO_FRAME_WORDS;
          if (!more_q) begin
            has_last_q <= 1'b1;
            last_end_frame_q <= write_frame_q;
            last_end_word_q <= slice_end;
            last_directed_q <= !candidate_discovery_q;
            state_q <= PLAN_IDLE;
          end
        end

        default: state_q <= PLAN_IDLE;
      endcase

      if (discovery_enable_i && !discovery_enable_q) begin
        armed_q <= 1'b1;
      end

      if (timeline_restart_i) begin
        state_q <= PLAN_IDLE;
        valid_q <= '0;
        armed_q <= 1'b1;
        deferrals_q <= '0;
        has_last_q <= 1'b0;
        window_plan_valid_o <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fronthaul entries and the deferral check
  // ---------------------------------------------------------------------------

  assign fh_onus_valid_o = !swap_owed;

  elw_rng_fronthaul u_fronthaul (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (timeline_restart_i),
      .commit_accepted_i(commit_accepted_i),
      .commit_swap_i    (commit_swap_i),
      .fh_entry_valid_i (fh_entry_valid_i),
      .fh_commit_valid_i(fh_commit_valid_i),
      .fh_entry_i       (fh_entry_i),
      .swap_owed_o      (swap_owed),
      .committed_ready_o(committed_ready),
      .fh_onus_o        (fh_onus_o),
      .check_start_i    (check_start_q),
      .check_committed_i(committed_q),
      .check_frame_i    (planned_q[PHASE_W-1:0]),
      .window_low_i     (window_low_q),
      .window_high_i    (window_high_q),
      .margin_i         (drift_margin_i),
      .check_done_o     (check_done),
      .check_meet_o     (check_meet)
  );

  // ---------------------------------------------------------------------------
  // Slices of the frame being written
  // ---------------------------------------------------------------------------

  assign slice_end = more_q ? word_t'(WORDS_PER_FRAME) : remaining_q[WORD_W-1:0];
  assign write = (state_q == PLAN_WRITE) && !timeline_restart_i;
  assign write_index = write_frame_q[INDEX_W-1:0];

  always_comb begin
    write_data = '0;
    write_data.frame = write_frame_q;
    if (write_first_q) begin
      write_data.slices.tail_end = tail_q;
      write_data.slices.open_end = slice_end;
      write_data.slices.open = window_t'{
          valid: 1'b1,
          discovery: candidate_discovery_q,
          onu: candidate_onu_q,
          start: candidate_start_q,
          length: candidate_length_q
      };
    end else begin
      write_data.slices.tail_end = slice_end;
    end
  end

  `ELW_ASSERT(plan_when_idle, clk_i, rst_ni, plan_start_i |-> (state_q == PLAN_IDLE))
  `ELW_ASSERT(event_taken, clk_i, rst_ni, (state_q == PLAN_DECIDE) |-> !event_valid_o)
  `ELW_ASSERT(directed_spaced, clk_i, rst_ni, (state_q == PLAN_WINDOW) |-> !too_close)
  `ELW_ASSERT(slices_in_frame, clk_i, rst_ni, write |-> (slice_end <= word_t'(WORDS_PER_FRAME)))
  `ELW_ASSERT(window_in_bound, clk_i, rst_ni,
              write |-> (window_end_q <= SPAN_W'(MAX_WINDOW_WORDS + WORDS_PER_FRAME)))
  // A write must not reach the entry of the build's previous frame
  `ELW_ASSERT(write_within_table, clk_i, rst_ni,
              write |-> ((write_frame_q - frame_q + 1'b1) < frame_t'(ENTRIES)))

endmodule
