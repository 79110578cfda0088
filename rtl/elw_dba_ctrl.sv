// Allocator sequencer

module elw_dba_ctrl
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1,
    parameter int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P),
    localparam int unsigned OVERHEAD_W = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame schedule
    /* verilator lint_off UNUSEDSIGNAL */
    // The allocator reads only its own fields of the configuration
    input config_t                           config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input profile_entry_t                    profile_active_i  [NUM_PROFILES],
    input logic                              build_start_i,
    input frame_t                            build_frame_i,
    input logic                              timeline_restart_i,
    input logic           [NUM_CHANNELS-1:0] budget_valid_i,
    input logic                              sla_busy_i,

    // Build settings
    output frame_t                  frame_o,
    output logic   [ QUANTUM_W-1:0] quantum_o,
    output logic   [           7:0] poll_interval_o,
    output len_t                    poll_words_o,
    output logic   [OVERHEAD_W-1:0] overhead_o     [NUM_PROFILES],
    output logic                    build_clear_o,
    output logic                    rpt_lock_o,

    // Build abort and memory clear
    output logic               abort_o,
    output logic               cut_o,
    output logic               clear_o,
    output logic               clear_all_o,
    output logic [INDEX_W-1:0] clear_queue_o,

    // Fixed preload
    output logic preload_enable_o,
    input  logic preload_idle_i,

    // Refill and assured pass
    output logic               assured_start_o,
    output logic [INDEX_W-1:0] assured_first_o,
    input  logic               shortfall_i,
    input  logic [INDEX_W-1:0] shortfall_queue_i,
    input  logic               pass_busy_i,

    // Rounds
    output logic               round_start_o,
    output logic               round_tier_o,
    output logic [INDEX_W-1:0] round_first_o,
    output logic               last_round_o,
    input  logic               scan_busy_i,
    input  logic               granted_i,
    input  logic [INDEX_W-1:0] granted_queue_i,

    // Final sweep
    output logic refund_hold_o,
    input  logic refund_idle_i,
    output logic sweep_start_o,
    input  logic sweep_drained_i,
    input  logic sweep_done_i
);

  `include "elw_assert.svh"

  localparam int unsigned LOCK_WAIT = 8;
  localparam int unsigned LOCK_COUNT_W = $clog2(LOCK_WAIT + 1);

  typedef enum logic [2:0] {
    CTRL_CLEAR,
    CTRL_IDLE,
    CTRL_LOAD,
    CTRL_ASSURED,
    CTRL_SCAN,
    CTRL_DRAIN,
    CTRL_HOLD,
    CTRL_SWEEP
  } ctrl_state_e;

  ctrl_state_e state_q;
  logic clear_all_q;
  logic [INDEX_W-1:0] clear_queue_q;
  logic build_pending_q;
  frame_t pending_frame_q;
  logic restart_q;
  logic cut_q;

  frame_t frame_q;
  logic [QUANTUM_W-1:0] quantum_q;
  logic [3:0] round_limit_q;
  logic [7:0] poll_interval_q;
  len_t poll_words_q;
  logic [MARGIN_W-1:0] margin_q;
  logic lock_q;
  logic [LOCK_COUNT_W-1:0] lock_count_q;
  logic [NUM_CHANNELS-1:0] budget_seen_q;

  logic [OVERHEAD_W-1:0] frame_part_q[NUM_PROFILES];
  logic [OVERHEAD_W-1:0] margin_part_q[NUM_PROFILES];
  logic [OVERHEAD_W-1:0] overhead_q[NUM_PROFILES];

  logic [INDEX_W-1:0] assured_first_q;
  logic shortfall_seen_q;
  logic [INDEX_W-1:0] shortfall_queue_q;
  logic tier_q;
  logic [3:0] round_q;
  logic round_granted_q;
  logic tier_granted_q;
  logic [INDEX_W-1:0] tier_last_q;
  logic [INDEX_W-1:0] round_first_q[2];

  logic build_clear_q;
  logic assured_start_q;
  logic round_start_q;
  logic sweep_start_q;

  logic start_build;
  logic load_done;
  logic round_again;
  logic [INDEX_W-1:0] next_first;
  logic [3:0] round_limit;

  // Keep at least one round per tier whatever the register holds
  assign round_limit = (config_i.round_limit == '0) ? 4'd1 :
      (config_i.round_limit > 4'(MAX_ROUNDS)) ? 4'(MAX_ROUNDS) : config_i.round_limit;

  assign start_build = (state_q == CTRL_IDLE) && build_pending_q;
  assign load_done = (&budget_seen_q) && preload_idle_i && !sla_busy_i &&
      (lock_count_q == LOCK_COUNT_W'(LOCK_WAIT));
  assign round_again = round_granted_q && (round_q != round_limit_q);
  assign next_first = tier_last_q + 1'b1;

  // Step the build phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CTRL_CLEAR;
      clear_all_q <= 1'b1;
      clear_queue_q <= '0;
      assured_first_q <= '0;
      shortfall_seen_q <= 1'b0;
      shortfall_queue_q <= '0;
      tier_q <= 1'b0;
      round_q <= '0;
      round_granted_q <= 1'b0;
      tier_granted_q <= 1'b0;
      tier_last_q <= '0;
      round_first_q[0] <= '0;
      round_first_q[1] <= '0;
      lock_q <= 1'b0;
      build_clear_q <= 1'b0;
      assured_start_q <= 1'b0;
      round_start_q <= 1'b0;
      sweep_start_q <= 1'b0;
    end else begin
      build_clear_q   <= 1'b0;
      assured_start_q <= 1'b0;
      round_start_q   <= 1'b0;
      sweep_start_q   <= 1'b0;

      if (shortfall_i && !shortfall_seen_q) begin
        shortfall_seen_q  <= 1'b1;
        shortfall_queue_q <= shortfall_queue_i;
      end
      if (granted_i) begin
        round_granted_q <= 1'b1;
        tier_granted_q <= 1'b1;
        tier_last_q <= granted_queue_i;
      end

      case (state_q)
        CTRL_CLEAR: begin
          clear_queue_q <= clear_queue_q + 1'b1;
          if (clear_queue_q == INDEX_W'(NUM_QUEUES_P - 1)) begin
            state_q <= CTRL_IDLE;
            clear_all_q <= 1'b0;
          end
        end

        CTRL_IDLE: begin
          if (build_pending_q) begin
            state_q <= CTRL_LOAD;
            lock_q <= 1'b1;
            build_clear_q <= 1'b1;
            round_q <= '0;
          end
        end

        CTRL_LOAD: begin
          if (load_done) begin
            state_q <= CTRL_ASSURED;
            assured_start_q <= 1'b1;
            shortfall_seen_q <= 1'b0;
          end
        end

        CTRL_ASSURED: begin
          if (!assured_start_q && !pass_busy_i) begin
            if (shortfall_seen_q) begin
              assured_first_q <= shortfall_queue_q;
            end
            state_q <= CTRL_SCAN;
            tier_q <= 1'b0;
            round_q <= 4'd1;
            round_granted_q <= 1'b0;
            tier_granted_q <= 1'b0;
            round_start_q <= 1'b1;
          end
        end

        CTRL_SCAN: begin
          if (!round_start_q && !scan_busy_i) begin
            state_q <= CTRL_DRAIN;
          end
        end

        // Let the write-back land before the round's outcome is read
        CTRL_DRAIN: begin
          if (!pass_busy_i) begin
            round_granted_q <= 1'b0;
            if (round_again) begin
              state_q <= CTRL_SCAN;
              round_q <= round_q + 1'b1;
              round_start_q <= 1'b1;
            end else begin
              if (tier_granted_q) begin
                round_first_q[tier_q] <= next_first;
              end
              tier_granted_q <= 1'b0;
              if (!tier_q) begin
                state_q <= CTRL_SCAN;
                tier_q <= 1'b1;
                round_q <= 4'd1;
                round_start_q <= 1'b1;
              end else begin
                state_q <= CTRL_HOLD;
              end
            end
          end
        end

        CTRL_HOLD: begin
          if (refund_idle_i) begin
            state_q <= CTRL_SWEEP;
            sweep_start_q <= 1'b1;
          end
        end

        CTRL_SWEEP: begin
          if (!sweep_start_q && sweep_drained_i) begin
            lock_q <= 1'b0;
          end
          if (!sweep_start_q && sweep_done_i) begin
            state_q <= CTRL_IDLE;
          end
        end

        default: state_q <= CTRL_IDLE;
      endcase

      // Drop the build at a restart, in whatever phase, and clear the state it may have written.
      // Each phase sets its own counters and flags as it starts.
      if (timeline_restart_i) begin
        state_q <= CTRL_CLEAR;
        clear_queue_q <= '0;
        lock_q <= 1'b0;
        assured_first_q <= '0;
        round_first_q[0] <= '0;
        round_first_q[1] <= '0;
      end
    end
  end

  // Hold a build start that arrives while busy. A restart drops a start of the old timeline
  // still waiting, but keeps one that comes in the restart cycle, as placement does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_pending_q <= 1'b0;
      pending_frame_q <= '0;
    end else begin
      if (build_start_i) begin
        build_pending_q <= 1'b1;
        pending_frame_q <= build_frame_i;
      end else if (start_build || timeline_restart_i) begin
        build_pending_q <= 1'b0;
      end
    end
  end

  // Note the restart cycle, and a cut build until the next build start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
      cut_q <= 1'b0;
    end else begin
      restart_q <= timeline_restart_i;
      if (build_start_i) begin
        cut_q <= 1'b0;
      end else if (timeline_restart_i) begin
        cut_q <= 1'b1;
      end
    end
  end

  // Latch the settings of the build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      quantum_q <= '0;
      round_limit_q <= 4'd1;
      poll_interval_q <= '0;
      poll_words_q <= '0;
      margin_q <= '0;
    end else if (start_build) begin
      frame_q <= pending_frame_q;
      quantum_q <= config_i.quantum;
      round_limit_q <= round_limit;
      poll_interval_q <= config_i.report_interval;
      poll_words_q <= config_i.report_grant_words;
      margin_q <= config_i.drift_margin;
    end
  end

  // Count the cycles since the lock rose
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q <= '0;
    end else if (!lock_q) begin
      lock_count_q <= '0;
    end else if (lock_count_q != LOCK_COUNT_W'(LOCK_WAIT)) begin
      lock_count_q <= lock_count_q + 1'b1;
    end
  end

  // Collect the budget pulses of the next build. A pulse in the restart cycle belongs to the
  // cut build.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_seen_q <= '0;
    end else if (timeline_restart_i) begin
      budget_seen_q <= '0;
    end else if (state_q == CTRL_SWEEP && !sweep_start_q && sweep_done_i) begin
      budget_seen_q <= '0;
    end else begin
      budget_seen_q <= budget_seen_q | budget_valid_i;
    end
  end

  // Add up the burst overhead of each profile over two cycles
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      frame_part_q[p] <= OVERHEAD_W'(profile_active_i[p].guard) +
          OVERHEAD_W'(profile_active_i[p].preamble);
      margin_part_q[p] <= OVERHEAD_W'({margin_q, 1'b0}) +
          OVERHEAD_W'(profile_active_i[p].delimiter);
      overhead_q[p] <= frame_part_q[p] + margin_part_q[p];
    end
  end

  assign frame_o = frame_q;
  assign quantum_o = quantum_q;
  assign poll_interval_o = poll_interval_q;
  assign poll_words_o = poll_words_q;
  assign overhead_o = overhead_q;
  // Drop a phase start raised in the restart cycle
  assign build_clear_o = build_clear_q && !restart_q;
  assign rpt_lock_o = lock_q;

  assign abort_o = timeline_restart_i;
  assign cut_o = cut_q;
  assign clear_o = state_q == CTRL_CLEAR;
  assign clear_all_o = (state_q == CTRL_CLEAR) && clear_all_q;
  assign clear_queue_o = clear_queue_q;

  assign preload_enable_o = (state_q == CTRL_LOAD) && !(&budget_seen_q);
  assign assured_start_o = assured_start_q && !restart_q;
  assign assured_first_o = assured_first_q;
  assign round_start_o = round_start_q && !restart_q;
  assign round_tier_o = tier_q;
  assign round_first_o = round_first_q[tier_q];
  assign last_round_o = round_q == round_limit_q;
  assign refund_hold_o = (state_q == CTRL_CLEAR && clear_all_q) || state_q == CTRL_HOLD ||
      state_q == CTRL_SWEEP;
  assign sweep_start_o = sweep_start_q && !restart_q;

  // Sequencer checks
  `ELW_ASSERT(start_not_overlapping, clk_i, rst_ni, build_start_i |-> !build_pending_q)
  `ELW_ASSERT(cut_build_idle, clk_i, rst_ni,
              cut_q |-> !(assured_start_o || round_start_o || sweep_start_o))
  `ELW_ASSERT(cut_build_unlocked, clk_i, rst_ni, cut_q |-> !lock_q)
  `ELW_ASSERT(clear_before_build, clk_i, rst_ni, cut_q |-> (state_q inside {CTRL_CLEAR, CTRL_IDLE}))
  `ELW_ASSERT(budget_between_builds, clk_i, rst_ni,
              (|budget_valid_i) |-> (state_q inside {CTRL_CLEAR, CTRL_IDLE, CTRL_LOAD}))
  `ELW_ASSERT(one_budget_per_build, clk_i, rst_ni, !(|(budget_valid_i & budget_seen_q)))
  `ELW_ASSERT_F(
      lock_during_passes, clk_i, rst_ni,
      lock_q || !(state_q inside {CTRL_LOAD, CTRL_ASSURED, CTRL_SCAN, CTRL_DRAIN, CTRL_HOLD}))
  `ELW_ASSERT_F(round_in_range, clk_i, rst_ni, round_q <= round_limit_q)
  `ELW_ASSERT_KNOWN(state_known, clk_i, rst_ni, state_q)

endmodule
