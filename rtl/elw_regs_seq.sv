// Commit and frame sequencer

module elw_regs_seq
  import elw_pkg::*;
  import elw_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Frame tick and time base status
    input logic   frame_tick_i,
    input frame_t tick_frame_i,
    input logic   word_up_i,
    input logic   timeline_restart_i,

    // Host control
    input logic              enable_i,
    input logic [LEAD_W-1:0] lead_i,
    input logic              commit_request_i,
    input logic              profile_fail_i,

    // Table checkers
    output logic                             check_start_o,
    output frame_t                           check_frame_o,
    input  logic           [CHECK_PORTS-1:0] check_done_i,
    input  commit_status_e                   check_status_i[CHECK_PORTS],

    // Commit state
    output logic           commit_pending_o,
    output commit_status_e commit_status_o,
    output logic           commit_accepted_o,
    output frame_t         commit_frame_o,
    output logic           commit_swap_o,
    output event_t         commit_event_o,

    // Frame schedule
    output frame_t rx_frame_o,
    output logic   build_start_o,
    output frame_t build_frame_o,
    output frame_t next_frame_o
);

  `include "elw_assert.svh"

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_CHECK,
    SEQ_PASSED,
    SEQ_ACCEPTED,
    SEQ_SWAP
  } commit_state_e;

  commit_state_e  state_q;
  commit_status_e status_q;
  logic           check_start_q;
  frame_t         check_frame_q;
  frame_t         commit_frame_q;
  logic           tick_seen_q;
  logic           profile_fail_q;
  logic           checks_finished;
  logic           checks_stale;
  commit_status_e refuse_code;
  logic           tick_settling;
  logic           building_stops;
  logic           accept_frame;
  frame_t         frame_distance;
  logic           frame_reached;
  logic           swap_accepted_q;
  logic           restarted_q;

  frame_t         rx_frame_q;
  frame_t         lead_frame_q;
  logic           tick_delay_q;
  logic           build_enable_q;
  logic           restart_q;
  logic           restart_now;
  logic           built_q;
  frame_t         lead_distance;
  frame_t         rx_distance;
  logic           built_passed;
  logic           count_kept;
  logic           swap_unaccepted;
  logic           swapped_q;
  logic           skip_next;
  logic           build_select;
  logic           build_start_q;
  frame_t         build_frame_q;
  frame_t         next_frame_q;

  // Pick the first failing check in table order. The status codes follow the order of the
  // checks, WINDOW_CAPACITY last, so the smallest failing code is the first failing check.
  always_comb begin
    refuse_code = profile_fail_q ? COMMIT_PROFILE_OFFSET : COMMIT_OK;
    for (int k = 0; k < CHECK_PORTS; k++) begin
      if (check_status_i[k] != COMMIT_OK &&
          (refuse_code == COMMIT_OK || check_status_i[k] < refuse_code)) begin
        refuse_code = check_status_i[k];
      end
    end
  end

  // Wait one cycle after the start pulse, because done still shows the last run then
  assign checks_finished = (state_q == SEQ_CHECK) && !check_start_q && (&check_done_i);
  assign checks_stale = tick_seen_q || frame_tick_i;

  // Hold a check start from the tick until NEXT_FRAME counts that tick's build. E is taken from
  // NEXT_FRAME, which moves one cycle after the build start.
  assign tick_settling = frame_tick_i || tick_delay_q || build_start_q;

  // Judge the tick. Without a restart this tick builds NEXT_FRAME, so the same value tells
  // whether it builds E - 17 and whether it has reached E.
  assign building_stops = !(enable_i && word_up_i) || restart_q || timeline_restart_i;
  assign accept_frame = (check_frame_q - next_frame_q) == frame_t'(COMMIT_FRAMES_AHEAD);
  assign frame_distance = next_frame_q - commit_frame_q;
  assign frame_reached = !frame_distance[FRAME_W-1];

  // Step the commit state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
      status_q <= COMMIT_OK;
      check_start_q <= 1'b0;
      check_frame_q <= '0;
      commit_frame_q <= '0;
      tick_seen_q <= 1'b0;
      profile_fail_q <= 1'b0;
      swap_accepted_q <= 1'b0;
      restarted_q <= 1'b0;
    end else begin
      check_start_q <= 1'b0;
      unique case (state_q)
        SEQ_IDLE: begin
          if (commit_request_i) begin
            state_q  <= SEQ_START;
            status_q <= COMMIT_PENDING;
          end
        end
        SEQ_START: begin
          if (!tick_settling) begin
            state_q <= SEQ_CHECK;
            check_start_q <= 1'b1;
            check_frame_q <= next_frame_q + frame_t'(COMMIT_FRAMES_AHEAD);
            tick_seen_q <= 1'b0;
            profile_fail_q <= profile_fail_i;
          end
        end
        SEQ_CHECK: begin
          if (frame_tick_i) begin
            tick_seen_q <= 1'b1;
          end
          if (checks_finished) begin
            if (checks_stale) begin
              state_q <= SEQ_START;
            end else if (refuse_code == COMMIT_OK) begin
              state_q <= SEQ_PASSED;
            end else begin
              state_q  <= SEQ_IDLE;
              status_q <= refuse_code;
            end
          end
        end
        // Swap a checked commit at once at a tick that finds building stopped or restarted,
        // because no build continues from the old banks. Otherwise a commit made while disabled
        // would wait for a build of E - 17 that never comes.
        SEQ_PASSED: begin
          if (frame_tick_i) begin
            if (building_stops) begin
              state_q <= SEQ_SWAP;
              status_q <= COMMIT_OK;
              commit_frame_q <= check_frame_q;
              swap_accepted_q <= 1'b0;
            end else if (accept_frame) begin
              state_q <= SEQ_ACCEPTED;
              status_q <= COMMIT_OK;
              commit_frame_q <= check_frame_q;
            end else begin
              state_q <= SEQ_START;
            end
          end
        end
        // Keep E only through the swap at the tick that builds it. A swap at a
        // stopped tick clears E, and a restart ends the acceptance at once, so
        // that a count restarted below E finds no old E in force.
        SEQ_ACCEPTED: begin
          if (timeline_restart_i) begin
            restarted_q <= 1'b1;
          end
          if (frame_tick_i && (building_stops || frame_reached)) begin
            state_q <= SEQ_SWAP;
            swap_accepted_q <= !building_stops;
            restarted_q <= 1'b0;
          end
        end
        SEQ_SWAP: begin
          state_q <= SEQ_IDLE;
        end
        default: begin
          state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign check_start_o = check_start_q;
  assign check_frame_o = check_frame_q;
  assign commit_pending_o = (state_q != SEQ_IDLE);
  assign commit_status_o = status_q;
  // Keep the acceptance through the swap at E only. Any other swap leaves no frame E in force,
  // so admission and placement treat it as a plain swap.
  assign commit_accepted_o = ((state_q == SEQ_ACCEPTED) && !restarted_q) ||
      ((state_q == SEQ_SWAP) && swap_accepted_q);
  assign commit_frame_o = commit_frame_q;
  assign commit_swap_o = (state_q == SEQ_SWAP);

  // Raise commit events
  always_comb begin
    commit_event_o = '0;
    if (state_q == SEQ_SWAP) begin
      commit_event_o.valid = 1'b1;
      commit_event_o.event_type = EVT_COMMIT_DONE;
      commit_event_o.frame = rframe_t'(rx_frame_q);
    end else if (checks_finished && !checks_stale && refuse_code != COMMIT_OK) begin
      commit_event_o.valid = 1'b1;
      commit_event_o.event_type = EVT_COMMIT_REFUSED;
      commit_event_o.id = EVENT_ID_W'(refuse_code);
      commit_event_o.frame = rframe_t'(rx_frame_q);
    end
  end

  // Latch the tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_frame_q <= '0;
      lead_frame_q <= '0;
      tick_delay_q <= 1'b0;
      build_enable_q <= 1'b0;
    end else begin
      tick_delay_q <= frame_tick_i;
      if (frame_tick_i) begin
        rx_frame_q <= tick_frame_i;
        lead_frame_q <= tick_frame_i + frame_t'(lead_i);
        build_enable_q <= enable_i && word_up_i;
      end
    end
  end

  // Restart the counter after a tick without a build or a timeline restart. Clearing and
  // setting enable between two ticks keeps the counter, because no build was missed.
  assign restart_now  = restart_q || timeline_restart_i;
  assign build_select = tick_delay_q && build_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b1;
    end else if (timeline_restart_i) begin
      restart_q <= 1'b1;
    end else if (build_select) begin
      restart_q <= 1'b0;
    end else if (tick_delay_q) begin
      restart_q <= 1'b1;
    end
  end

  // Keep the count at a restart while the last frame built lies at or after R + L, so that no
  // frame is built twice after the lead drops. A timeline restart forgets every frame built.
  assign lead_distance = lead_frame_q - next_frame_q;
  assign count_kept = built_q && !timeline_restart_i && lead_distance[FRAME_W-1];

  // Forget the last frame built once R passes it by the smallest lead. No later R + L can reach
  // it then, and the serial compare above cannot wrap however long building stays off.
  assign rx_distance = next_frame_q - rx_frame_q;
  assign built_passed = rx_distance[FRAME_W-1] || (rx_distance <= frame_t'(MIN_LEAD));

  // Skip the frame after the last one built when the banks swapped without an acceptance since
  // that build. Its carried tail comes from a frame built against the old head items, which the
  // commit checks never compared with the new tables.
  assign swap_unaccepted = (state_q == SEQ_SWAP) && !swap_accepted_q;
  assign skip_next = (swapped_q || swap_unaccepted) && built_q && !timeline_restart_i &&
      (lead_distance[FRAME_W-1] || (lead_distance == '0));

  // Hold the swap until the next build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swapped_q <= 1'b0;
    end else begin
      swapped_q <= !build_start_q && (swapped_q || swap_unaccepted);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= 1'b0;
    end else if (timeline_restart_i) begin
      built_q <= 1'b0;
    end else if (build_start_q) begin
      built_q <= 1'b1;
    end else if (tick_delay_q && built_passed) begin
      built_q <= 1'b0;
    end
  end

  // Start the build two cycles after the tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_start_q <= 1'b0;
      build_frame_q <= '0;
      next_frame_q  <= '0;
    end else begin
      build_start_q <= build_select;
      if (build_select) begin
        if (restart_now && skip_next) begin
          build_frame_q <= next_frame_q + 1'b1;
        end else if (restart_now && !count_kept) begin
          build_frame_q <= lead_frame_q;
        end else begin
          build_frame_q <= next_frame_q;
        end
      end
      if (build_start_q) begin
        next_frame_q <= build_frame_q + 1'b1;
      end
    end
  end

  assign rx_frame_o = rx_frame_q;
  assign build_start_o = build_start_q;
  assign build_frame_o = build_frame_q;
  assign next_frame_o = next_frame_q;

  // Sequencer checks
  logic pending_state;
  logic checking;
  logic accepted;
  logic build_before_swap;

  assign pending_state = (state_q == SEQ_START) || (state_q == SEQ_CHECK) ||
      (state_q == SEQ_PASSED);
  assign checking = (state_q == SEQ_CHECK) && !check_start_q;
  assign accepted = (state_q == SEQ_ACCEPTED);
  assign build_before_swap = build_select && accepted && !restart_now;

  // Note any build since the timeline restart, without the ageing of built_q
  logic   frame_built_q;
  frame_t build_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_built_q <= 1'b0;
    end else if (timeline_restart_i) begin
      frame_built_q <= 1'b0;
    end else if (build_start_q) begin
      frame_built_q <= 1'b1;
    end
  end

  assign build_step = build_frame_q - next_frame_q;

  `ELW_ASSERT(check_start_pulse, clk_i, rst_ni, check_start_o |=> !check_start_o)
  `ELW_ASSERT(check_start_settled, clk_i, rst_ni, check_start_o |-> !$past(tick_settling))
  `ELW_ASSERT(check_frame_held, clk_i, rst_ni, checking |-> $stable(check_frame_o))
  `ELW_ASSERT(swap_after_tick, clk_i, rst_ni, commit_swap_o |-> $past(frame_tick_i))
  `ELW_ASSERT(accept_after_tick, clk_i, rst_ni, $rose(accepted) |-> $past(frame_tick_i))
  `ELW_ASSERT(build_after_tick, clk_i, rst_ni, build_start_o |-> $past(frame_tick_i, 2))
  `ELW_ASSERT(swap_accepted, clk_i, rst_ni,
              (commit_swap_o && commit_accepted_o) |->
              $past((state_q == SEQ_ACCEPTED) && !building_stops))
  `ELW_ASSERT_F(build_before_effect, clk_i, rst_ni, !build_before_swap || frame_distance[FRAME_W-1])
  `ELW_ASSERT_F(swap_not_checking, clk_i, rst_ni, !(commit_swap_o && check_start_q))
  `ELW_ASSERT_F(pending_status, clk_i, rst_ni, !pending_state || (status_q == COMMIT_PENDING))
  `ELW_ASSERT_F(idle_not_pending, clk_i, rst_ni, pending_state || (status_q != COMMIT_PENDING))
  `ELW_ASSERT_F(build_one_per_tick, clk_i, rst_ni, !(build_start_q && build_select))
  `ELW_ASSERT_F(build_after_last, clk_i, rst_ni,
                !(build_start_q && frame_built_q) || !build_step[FRAME_W-1])
  `ELW_ASSERT_F(refusal_is_a_check, clk_i, rst_ni,
                !checks_finished || (refuse_code != COMMIT_PENDING && refuse_code != COMMIT_BUSY))
  `ELW_ASSERT_KNOWN(check_known, clk_i, rst_ni, {check_start_o, build_start_o})
  `ELW_ASSERT_KNOWN(commit_known, clk_i, rst_ni, {commit_accepted_o, commit_swap_o})

endmodule
