// Commit and frame sequencer

module elw_regs_seq
  import elw_pkg::*;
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
    input  logic           [CHECK_PORTS-1:0] check_done_i,
    input  commit_status_e                   check_status_i[CHECK_PORTS],

    // Commit state
    output logic           commit_pending_o,
    output commit_status_e commit_status_o,
    output logic           commit_swap_o,
    output event_t         commit_event_o,

    // Frame schedule
    output frame_t rx_frame_o,
    output logic   build_start_o,
    output frame_t build_frame_o,
    output frame_t next_frame_o
);

  `include "elw_assert.svh"

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_CHECK,
    SEQ_ARMED,
    SEQ_SWAP
  } commit_state_e;

  commit_state_e  state_q;
  commit_status_e status_q;
  logic           check_start_q;
  logic           profile_fail_q;
  logic           checks_finished;
  commit_status_e refuse_code;

  frame_t         rx_frame_q;
  frame_t         lead_frame_q;
  logic           tick_delay_q;
  logic           build_enable_q;
  logic           restart_q;
  logic           restart_now;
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

  // Step the commit state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
      status_q <= COMMIT_OK;
      check_start_q <= 1'b0;
      profile_fail_q <= 1'b0;
    end else begin
      check_start_q <= 1'b0;
      unique case (state_q)
        SEQ_IDLE: begin
          if (commit_request_i) begin
            state_q <= SEQ_CHECK;
            status_q <= COMMIT_PENDING;
            check_start_q <= 1'b1;
            profile_fail_q <= profile_fail_i;
          end
        end
        SEQ_CHECK: begin
          if (checks_finished) begin
            if (refuse_code == COMMIT_OK) begin
              state_q  <= SEQ_ARMED;
              status_q <= COMMIT_OK;
            end else begin
              state_q  <= SEQ_IDLE;
              status_q <= refuse_code;
            end
          end
        end
        SEQ_ARMED: begin
          if (frame_tick_i) begin
            state_q <= SEQ_SWAP;
          end
        end
        SEQ_SWAP: begin
          state_q  <= SEQ_IDLE;
          status_q <= COMMIT_OK;
        end
        default: begin
          state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign check_start_o = check_start_q;
  assign commit_pending_o = (state_q != SEQ_IDLE);
  assign commit_status_o = status_q;
  assign commit_swap_o = (state_q == SEQ_SWAP);

  // Raise commit events
  always_comb begin
    commit_event_o = '0;
    if (state_q == SEQ_SWAP) begin
      commit_event_o.valid = 1'b1;
      commit_event_o.event_type = EVT_COMMIT_DONE;
      commit_event_o.frame = rframe_t'(rx_frame_q);
    end else if (checks_finished && refuse_code != COMMIT_OK) begin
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

  // Start the build two cycles after the tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_start_q <= 1'b0;
      build_frame_q <= '0;
      next_frame_q  <= '0;
    end else begin
      build_start_q <= build_select;
      if (build_select) begin
        build_frame_q <= restart_now ? lead_frame_q : next_frame_q;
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
  `ELW_ASSERT(check_start_pulse, clk_i, rst_ni, check_start_o |=> !check_start_o)
  `ELW_ASSERT(swap_after_tick, clk_i, rst_ni, commit_swap_o |-> $past(frame_tick_i))
  `ELW_ASSERT(build_after_tick, clk_i, rst_ni, build_start_o |-> $past(frame_tick_i, 2))
  `ELW_ASSERT_F(swap_not_checking, clk_i, rst_ni, !(commit_swap_o && check_start_q))
  `ELW_ASSERT_F(pending_status, clk_i, rst_ni,
                (state_q != SEQ_CHECK) || (status_q == COMMIT_PENDING))
  `ELW_ASSERT_F(idle_not_pending, clk_i, rst_ni,
                (state_q == SEQ_CHECK) || (status_q != COMMIT_PENDING))
  `ELW_ASSERT_F(build_one_per_tick, clk_i, rst_ni, !(build_start_q && build_select))
  `ELW_ASSERT_F(refusal_is_a_check, clk_i, rst_ni,
                !checks_finished || (refuse_code != COMMIT_PENDING && refuse_code != COMMIT_BUSY))
  `ELW_ASSERT_KNOWN(commit_known, clk_i, rst_ni, {check_start_o, commit_swap_o, build_start_o})

endmodule
