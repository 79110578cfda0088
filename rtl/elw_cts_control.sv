// Cooperative path sequencer

module elw_cts_control
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS   = 1,
    localparam int unsigned LANE_W         = $clog2(BOOKING_HORIZON),
    localparam int unsigned SEALED_INDEX_W = $clog2(MAX_LEAD)
) (
    input logic clk_i,
    input logic rst_ni,

    // Time
    input  frame_t rx_frame_i,
    input  logic   timeline_restart_i,
    input  logic   snapshot_update_i,
    input  logic   snapshot_valid_i,
    output logic   time_blocked_o,

    // Seal pointers and the frames held in the booking lanes
    input  logic   [NUM_CHANNELS-1:0] seal_valid_i,
    input  frame_t                    seal_frame_i[NUM_CHANNELS],
    output logic   [NUM_CHANNELS-1:0] seal_known_o,
    output frame_t                    seal_frame_o[NUM_CHANNELS],
    output logic   [NUM_CHANNELS-1:0] base_known_o,
    output frame_t                    base_frame_o[NUM_CHANNELS],
    output frame_t                    base_last_o [NUM_CHANNELS],
    output logic                      base_moved_o,

    // Entries of the sealed bookings, bit k for the frame whose low bits are k
    output logic [MAX_LEAD-1:0] sealed_fill_o[NUM_CHANNELS],
    output logic [MAX_LEAD-1:0] sealed_drop_o[NUM_CHANNELS],

    // Admission
    input  logic drained_i,
    input  logic restart_wait_i,
    output logic hold_o,
    output logic exclusive_o,

    // Blocking passes over frames that a booking can see
    input  logic blocks_urgent_i,
    input  logic blocks_changed_i,
    output logic blocks_stale_o,

    // Commit
    input logic commit_accepted_i,
    input frame_t commit_frame_i,
    output logic commit_limit_valid_o,
    output frame_t commit_limit_frame_o,
    output logic boundary_known_o,
    output frame_t boundary_o[NUM_CHANNELS],
    input logic commit_swap_i,
    input logic stream_done_i,
    output logic commit_active_o,
    output logic match_start_o,
    input logic match_done_i,
    output logic retire_apply_o,
    output logic install_start_o,
    input logic install_done_i,
    output logic capture_clear_o,

    // Sweeps
    output logic                          sweep_start_o,
    output logic                          sweep_retire_o,
    output logic                          sweep_channel_o,
    output logic    [BOOKING_HORIZON-1:0] sweep_dead_o,
    output logic    [BOOKING_HORIZON-1:0] sweep_clear_o,
    output logic                          sweep_sum_o,
    output logic    [         LANE_W-1:0] sweep_sum_lane_o,
    output logic    [       MAX_LEAD-1:0] sweep_sealed_o,
    output rframe_t                       sweep_base_o,
    input  logic                          sweep_done_i
);

  `include "elw_assert.svh"

  localparam int unsigned LANES = BOOKING_HORIZON;
  localparam int unsigned ENTRIES = MAX_LEAD;

  typedef enum logic [3:0] {
    CONTROL_CLEAR   = 4'd0,
    CONTROL_IDLE    = 4'd1,
    CONTROL_SEAL    = 4'd2,
    CONTROL_DRAIN   = 4'd3,
    CONTROL_PICK    = 4'd4,
    CONTROL_GAP     = 4'd5,
    CONTROL_RESTART = 4'd6,
    CONTROL_MATCH   = 4'd7,
    CONTROL_RETIRE  = 4'd8,
    CONTROL_INSTALL = 4'd9,
    CONTROL_BLOCKS  = 4'd10
  } control_state_e;

  typedef enum logic [1:0] {
    SWEEP_CLEAR  = 2'd0,
    SWEEP_SEAL   = 2'd1,
    SWEEP_RETIRE = 2'd2
  } sweep_kind_e;

  control_state_e state_q;
  control_state_e state_d;
  logic channel_q;
  logic channel_d;
  logic launch;
  sweep_kind_e launch_kind;
  logic last_channel;

  logic [NUM_CHANNELS-1:0] seal_known_q;
  frame_t seal_frame_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] base_known_q;
  frame_t base_frame_q[NUM_CHANNELS];
  frame_t base_last_q[NUM_CHANNELS];
  logic base_moved_q;
  logic [NUM_CHANNELS-1:0] pending_q;
  frame_t target_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] gap;
  logic [NUM_CHANNELS-1:0] skip_q;
  logic [NUM_CHANNELS-1:0] plain;
  logic plain_channel;
  logic pending_channel;

  logic [NUM_CHANNELS-1:0] base_held;
  logic restart_pending_q;
  frame_t restart_frame_q;
  logic [ENTRIES-1:0] sealed_fill[NUM_CHANNELS];
  logic [ENTRIES-1:0] sealed_drop[NUM_CHANNELS];
  logic [ENTRIES-1:0] sealed_fill_q[NUM_CHANNELS];
  logic [ENTRIES-1:0] sealed_drop_q[NUM_CHANNELS];
  logic commit_hold_q;
  logic time_blocked_q;
  logic blocks_stale_q;
  logic exclusive_needed;
  logic seal_finish;
  logic restart_finish;
  logic retire_launch;
  logic commit_limit_valid_q;
  frame_t commit_limit_frame_q;
  logic boundary_known_q;
  frame_t boundary_q[NUM_CHANNELS];

  // Lanes of the frames from base up to one before target, among the sixteen held
  function automatic logic [LANES-1:0] lanes_before(input frame_t base, input frame_t target,
                                                    input logic with_base);
    frame_t span;
    logic [LANE_W-1:0] ahead;
    logic [LANES-1:0] lanes;

    span = target - base;
    for (int l = 0; l < LANES; l++) begin
      ahead = LANE_W'(l) - base[LANE_W-1:0];
      lanes[l] = ((span >= frame_t'(LANES)) || (frame_t'(ahead) < span)) &&
          (with_base || (ahead != '0));
    end
    return lanes;
  endfunction

  // Lanes of the frames from base up to one before the boundary, with the
  // base lane always among them. A boundary at or before base keeps the
  // base lane only.
  function automatic logic [LANES-1:0] lanes_sealed(input frame_t base, input frame_t boundary);
    frame_t span;
    logic [LANES-1:0] lanes;

    span = boundary - base;
    lanes = span[FRAME_W-1] ? '0 : lanes_before(base, boundary, 1'b1);
    lanes[base[LANE_W-1:0]] = 1'b1;
    return lanes;
  endfunction

  // Entries of the sealed frames from base back that lie after the receiver
  // frame of the restart
  function automatic logic [ENTRIES-1:0] entries_after(input frame_t base, input frame_t receiver);
    frame_t ahead;
    logic [SEALED_INDEX_W-1:0] back;
    logic [ENTRIES-1:0] entries;

    ahead = base - receiver;
    for (int k = 0; k < ENTRIES; k++) begin
      back = base[SEALED_INDEX_W-1:0] - SEALED_INDEX_W'(k);
      entries[k] = !ahead[FRAME_W-1] && (ahead > frame_t'(back));
    end
    return entries;
  endfunction

  // Open the entry of a frame sealed with a sweep to follow, and drop the
  // entries of the frames it skips. A frame beyond the lanes has no booking.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      frame_t span;
      logic [SEALED_INDEX_W-1:0] back;

      span = seal_frame_i[c] - base_frame_q[c];
      sealed_fill[c] = '0;
      sealed_drop[c] = restart_finish ? '1 : '0;
      for (int k = 0; k < ENTRIES; k++) begin
        back = seal_frame_i[c][SEALED_INDEX_W-1:0] - SEALED_INDEX_W'(k);
        if (seal_valid_i[c] && base_held[c]) begin
          if (back == '0) begin
            sealed_fill[c][k] = span < frame_t'(LANES);
            sealed_drop[c][k] = span >= frame_t'(LANES);
          end else begin
            sealed_drop[c][k] = frame_t'(back) < span;
          end
        end
      end
    end
  end

  // Register the entry changes before they fan out to every slot. The sweep
  // of the seal writes its first row several cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        sealed_fill_q[c] <= '0;
        sealed_drop_q[c] <= '0;
      end
    end else begin
      sealed_fill_q <= sealed_fill;
      sealed_drop_q <= sealed_drop;
    end
  end

  assign sealed_fill_o = sealed_fill_q;
  assign sealed_drop_o = sealed_drop_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gap[c]   = pending_q[c] && skip_q[c];
      plain[c] = pending_q[c] && !gap[c];
    end
    plain_channel   = 1'b0;
    pending_channel = 1'b0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (plain[c]) begin
        plain_channel = 1'(c);
      end
      if (pending_q[c]) begin
        pending_channel = 1'(c);
      end
    end
  end

  assign base_held = restart_finish ? '0 : base_known_q;
  assign exclusive_needed = restart_pending_q || commit_hold_q || (gap != '0) || blocks_urgent_i;
  assign last_channel = 32'(channel_q) == NUM_CHANNELS - 1;
  assign retire_launch = (state_q == CONTROL_MATCH) || (state_q == CONTROL_RETIRE);

  // ---------------------------------------------------------------------------
  // Jobs, one at a time
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    channel_d = channel_q;
    launch = 1'b0;
    launch_kind = SWEEP_CLEAR;
    match_start_o = 1'b0;
    retire_apply_o = 1'b0;
    install_start_o = 1'b0;
    capture_clear_o = 1'b0;
    seal_finish = 1'b0;
    restart_finish = 1'b0;

    unique case (state_q)
      CONTROL_CLEAR: begin
        if (sweep_done_i) begin
          if (last_channel) begin
            state_d = CONTROL_IDLE;
          end else begin
            channel_d = 1'b1;
            launch = 1'b1;
          end
        end
      end

      CONTROL_IDLE: begin
        if (exclusive_needed) begin
          state_d = CONTROL_DRAIN;
        end else if (plain != '0) begin
          state_d = CONTROL_SEAL;
          channel_d = plain_channel;
          launch = 1'b1;
          launch_kind = SWEEP_SEAL;
        end
      end

      CONTROL_SEAL, CONTROL_GAP: begin
        if (sweep_done_i) begin
          seal_finish = 1'b1;
          state_d = (state_q == CONTROL_SEAL) ? CONTROL_IDLE : CONTROL_PICK;
        end
      end

      CONTROL_DRAIN: begin
        if (drained_i) begin
          state_d = CONTROL_PICK;
        end
      end

      CONTROL_PICK: begin
        if (pending_q != '0) begin
          state_d = CONTROL_GAP;
          channel_d = pending_channel;
          launch = 1'b1;
          launch_kind = SWEEP_SEAL;
        end else if (restart_pending_q) begin
          // Wait for the lookups and lost bookings of the maps settled before the restart
          if (!restart_wait_i) begin
            state_d = CONTROL_RESTART;
            channel_d = 1'b0;
            launch = 1'b1;
            launch_kind = SWEEP_RETIRE;
          end
        end else if (commit_hold_q && stream_done_i) begin
          state_d = CONTROL_MATCH;
          match_start_o = 1'b1;
        end else if (blocks_urgent_i) begin
          state_d = CONTROL_BLOCKS;
        end else if (!commit_hold_q) begin
          state_d = CONTROL_IDLE;
        end
      end

      // Keep requests out until the frames they can see are up to date
      CONTROL_BLOCKS: begin
        if (!blocks_urgent_i) begin
          state_d = CONTROL_PICK;
        end
      end

      CONTROL_RESTART: begin
        if (sweep_done_i) begin
          if (last_channel) begin
            restart_finish = 1'b1;
            state_d = CONTROL_PICK;
          end else begin
            channel_d = 1'b1;
            launch = 1'b1;
            launch_kind = SWEEP_RETIRE;
          end
        end
      end

      CONTROL_MATCH: begin
        if (match_done_i) begin
          state_d = CONTROL_RETIRE;
          channel_d = 1'b0;
          launch = 1'b1;
          launch_kind = SWEEP_RETIRE;
        end
      end

      CONTROL_RETIRE: begin
        if (sweep_done_i) begin
          if (last_channel) begin
            state_d = CONTROL_INSTALL;
            retire_apply_o = 1'b1;
            install_start_o = 1'b1;
          end else begin
            channel_d = 1'b1;
            launch = 1'b1;
            launch_kind = SWEEP_RETIRE;
          end
        end
      end

      default: begin
        if (install_done_i) begin
          state_d = CONTROL_PICK;
          capture_clear_o = 1'b1;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sweep parameters, fixed for the whole sweep
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_start_o <= 1'b1;
      sweep_retire_o <= 1'b0;
      sweep_channel_o <= 1'b0;
      sweep_dead_o <= '0;
      sweep_clear_o <= '1;
      sweep_sum_o <= 1'b0;
      sweep_sum_lane_o <= '0;
      sweep_sealed_o <= '0;
      sweep_base_o <= '0;
    end else begin
      sweep_start_o <= launch;
      if (launch) begin
        sweep_channel_o <= channel_d;
        sweep_retire_o <= retire_launch;
        sweep_dead_o <= '0;
        sweep_clear_o <= '1;
        sweep_sum_o <= 1'b0;
        sweep_sum_lane_o <= '0;
        sweep_sealed_o <= '0;
        sweep_base_o <= '0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (channel_d == 1'(c)) begin
            sweep_base_o <= base_frame_q[c][RFRAME_W-1:0];
            if (launch_kind == SWEEP_SEAL) begin
              sweep_dead_o <= lanes_before(base_frame_q[c], target_q[c], 1'b0);
              sweep_clear_o <= lanes_before(base_frame_q[c], target_q[c], 1'b1);
              sweep_sum_o <= (target_q[c] - base_frame_q[c]) < 32'(LANES);
              sweep_sum_lane_o <= target_q[c][LANE_W-1:0];
            end else if (launch_kind == SWEEP_RETIRE) begin
              for (int l = 0; l < LANES; l++) begin
                sweep_dead_o[l] <= base_known_q[c] && (LANE_W'(l) != base_frame_q[c][LANE_W-1:0]);
              end

              // Count the bookings of the sealed frames after the receiver frame
              if (!retire_launch && base_known_q[c]) begin
                sweep_sealed_o <= entries_after(base_frame_q[c], restart_frame_q);
              end

              // Keep the sealed frames before the commit's effective frame
              if (retire_launch && base_known_q[c]) begin
                sweep_dead_o  <= ~lanes_sealed(base_frame_q[c], boundary_q[c]);
                sweep_clear_o <= ~lanes_sealed(base_frame_q[c], boundary_q[c]);
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State, seal pointers and pending work
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CONTROL_CLEAR;
      channel_q <= 1'b0;
      seal_known_q <= '0;
      base_known_q <= '0;
      pending_q <= '0;
      skip_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        seal_frame_q[c] <= '0;
        base_frame_q[c] <= '0;
        base_last_q[c] <= frame_t'(LANES - 1);
        target_q[c] <= '0;
      end
      restart_pending_q <= 1'b0;
      restart_frame_q <= '0;
      commit_hold_q <= 1'b0;
      commit_limit_valid_q <= 1'b0;
      commit_limit_frame_q <= '0;
      boundary_known_q <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        boundary_q[c] <= '0;
      end
      time_blocked_q <= 1'b0;
      base_moved_q   <= 1'b0;
      blocks_stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      channel_q <= channel_d;

      // Flag the first cycle in which the lanes hold other frames
      base_moved_q <= seal_finish || restart_finish || ((seal_valid_i & ~base_held) != '0);

      // The lanes now hold the frames from the new seal on
      if (seal_finish) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (channel_q == 1'(c)) begin
            pending_q[c] <= 1'b0;
            base_frame_q[c] <= target_q[c];
            base_last_q[c] <= target_q[c] + frame_t'(LANES - 1);
          end
        end
      end

      // Apply a seal at once and sweep behind it
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (restart_finish) begin
          seal_known_q[c] <= 1'b0;
          base_known_q[c] <= 1'b0;
          pending_q[c] <= 1'b0;
        end
        if (seal_valid_i[c]) begin
          seal_known_q[c] <= 1'b1;
          seal_frame_q[c] <= seal_frame_i[c];
          if (base_held[c]) begin
            pending_q[c] <= 1'b1;
            target_q[c]  <= seal_frame_i[c];
            // Note now whether the seal skips a frame. The lanes do not move
            // while the sweep is pending, so the note stays true.
            skip_q[c]    <= (seal_frame_i[c] - base_frame_q[c]) != 32'd1;
          end else begin
            base_known_q[c] <= 1'b1;
            base_frame_q[c] <= seal_frame_i[c];
            base_last_q[c]  <= seal_frame_i[c] + frame_t'(LANES - 1);
          end
        end
      end

      // Note the receiver frame of the old timeline. The first tick of the
      // new one can come before the restart sweep.
      if (timeline_restart_i && !restart_pending_q) begin
        restart_frame_q <= rx_frame_i;
      end

      if (timeline_restart_i) begin
        restart_pending_q <= 1'b1;
      end else if (restart_finish) begin
        restart_pending_q <= 1'b0;
      end

      if (commit_swap_i) begin
        commit_hold_q <= 1'b1;
      end else if (capture_clear_o) begin
        commit_hold_q <= 1'b0;
      end

      // Close the frames from E on while the commit waits and while the
      // tables are rebuilt after the swap. A restart or a swap without the
      // acceptance clears E, so every frame then takes the new entry map.
      if (timeline_restart_i || (commit_swap_i && !commit_accepted_i)) begin
        commit_limit_valid_q <= 1'b0;
      end else if (commit_accepted_i) begin
        commit_limit_valid_q <= 1'b1;
        commit_limit_frame_q <= commit_frame_i;
      end else if (capture_clear_o) begin
        commit_limit_valid_q <= 1'b0;
      end

      // Split the frames between the old and new entry indices. A swap
      // without an accepted commit hands the frames after the seal pointer
      // to the new tables.
      if (match_start_o) begin
        boundary_known_q <= 1'b1;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          boundary_q[c] <= commit_limit_valid_q ? commit_limit_frame_q : seal_frame_q[c] + 1'b1;
        end
      end else if (restart_finish) begin
        boundary_known_q <= 1'b0;
      end

      // Mark the requests in flight at a change of the blocked bits. The
      // request port closes in the next cycle, so the mark ends when they are done.
      if (blocks_changed_i) begin
        blocks_stale_q <= 1'b1;
      end else if (drained_i) begin
        blocks_stale_q <= 1'b0;
      end

      if (timeline_restart_i) begin
        time_blocked_q <= 1'b1;
      end else if (snapshot_update_i && snapshot_valid_i) begin
        time_blocked_q <= 1'b0;
      end
    end
  end

  assign time_blocked_o = time_blocked_q;
  assign blocks_stale_o = blocks_stale_q;
  assign seal_known_o = seal_known_q;
  assign seal_frame_o = seal_frame_q;
  assign base_known_o = base_known_q;
  assign base_frame_o = base_frame_q;
  assign base_last_o = base_last_q;
  assign base_moved_o = base_moved_q;
  assign commit_limit_valid_o = commit_limit_valid_q;
  assign commit_limit_frame_o = commit_limit_frame_q;
  assign boundary_known_o = boundary_known_q;
  assign boundary_o = boundary_q;
  assign hold_o = !((state_q == CONTROL_IDLE) || (state_q == CONTROL_SEAL)) || exclusive_needed;
  assign exclusive_o = !((state_q == CONTROL_IDLE) || (state_q == CONTROL_SEAL) ||
                         (state_q == CONTROL_DRAIN) || (state_q == CONTROL_PICK) ||
                         (state_q == CONTROL_BLOCKS));
  assign commit_active_o = (state_q == CONTROL_MATCH) || (state_q == CONTROL_RETIRE) ||
      (state_q == CONTROL_INSTALL);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    frame_t restart_ahead;

    // Every sealed frame after the receiver frame of a restart has an entry
    assign restart_ahead = base_frame_q[c] - restart_frame_q;
    `ELW_ASSERT_F(sealed_frames_kept, clk_i, rst_ni,
                  !((state_q == CONTROL_RESTART) && base_known_q[c] &&
                    (restart_ahead > frame_t'(ENTRIES)) && !restart_ahead[FRAME_W-1]))
    `ELW_ASSERT_F(skip_follows_target, clk_i, rst_ni,
                  !pending_q[c] || (skip_q[c] == ((target_q[c] - base_frame_q[c]) != 32'd1)))
    `ELW_ASSERT_F(last_follows_base, clk_i, rst_ni,
                  base_last_q[c] == base_frame_q[c] + frame_t'(LANES - 1))
    `ELW_ASSERT(seal_once_per_sweep, clk_i, rst_ni, seal_valid_i[c] |-> !pending_q[c])
    `ELW_ASSERT(seal_moves_on, clk_i, rst_ni,
                (seal_valid_i[c] && seal_known_q[c]) |->
                !(seal_frame_i[c] - seal_frame_q[c] - 1'b1 >= 32'h8000_0000))
  end
  `ELW_ASSERT_F(state_legal, clk_i, rst_ni, state_q <= CONTROL_BLOCKS)
  `ELW_ASSERT_F(exclusive_holds, clk_i, rst_ni, !exclusive_o || hold_o)

endmodule
