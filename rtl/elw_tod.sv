// Time base

module elw_tod
  import elw_pkg::*;
(
    input  logic                    clk_word_i,
    input  logic                    rst_word_ni,
    input  logic                    clk_core_i,
    input  logic                    rst_core_ni,
    input  logic                    pps_i,
    input  logic                    tod_load_valid_i,
    input  logic        [SEC_W-1:0] tod_load_seconds_i,
    input  logic        [ NS_W-1:0] tod_load_nanoseconds_i,
    input  logic                    tod_step_valid_i,
    input  logic signed [     31:0] tod_step_ns_i,
    input  logic                    tod_slew_valid_i,
    input  logic signed [     31:0] tod_slew_ns_i,
    input  logic                    tod_trim_valid_i,
    input  logic signed [     31:0] tod_trim_i,
    output logic                    frame_start_o,
    output frame_t                  word_frame_o,
    output word_t                   word_count_o,
    output logic                    frame_tick_o,
    output frame_t                  tick_frame_o,
    output snapshot_t               snapshot_o,
    output logic                    snapshot_update_o,
    output logic                    step_pending_o,
    output logic                    word_up_o,
    output logic                    timeline_restart_o,
    output logic                    timeline_live_o,
    output event_t                  event_o
);

  `include "elw_assert.svh"

  localparam word_t LAST_WORD = word_t'(WORDS_PER_FRAME - 1);
  localparam int unsigned INCREMENT_W = FRAC_W + 2;
  localparam int unsigned SUM_W = FRAC_W + 3;
  localparam logic [INCREMENT_W-1:0] NOMINAL_INCREMENT = {WORD_INCREMENT_NS, WORD_INCREMENT_FRAC};
  localparam int unsigned SLEW_SHIFT = FRAC_W - $clog2(SLEW_STEP_FRAC);
  localparam int unsigned SLEW_COUNT_W = 32 + SLEW_SHIFT;
  localparam logic signed [33:0] NS_PER_SECOND_WIDE = 34'sd1_000_000_000;

  // The remaining slew is kept as a signed count of SLEW_STEP_FRAC steps. It
  // starts as whole nanoseconds, and a power-of-two step divides 2^32, so the
  // count is exact and each word moves the time by one full step until the
  // count reaches zero.
  if ((SLEW_STEP_FRAC & (SLEW_STEP_FRAC - 1)) != 0) begin : g_slew_step_check
    $error("SLEW_STEP_FRAC must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Word and frame counter
  // ---------------------------------------------------------------------------

  word_t  word_q;
  frame_t frame_q;
  logic   frame_start_q;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      word_q <= '0;
      frame_q <= '0;
      frame_start_q <= 1'b1;
    end else if (word_q == LAST_WORD) begin
      word_q <= '0;
      frame_q <= frame_q + 1'b1;
      frame_start_q <= 1'b1;
    end else begin
      word_q <= word_q + 1'b1;
      frame_start_q <= 1'b0;
    end
  end

  // Hold the frame start low in reset. Every flop keeps its reset value in
  // the first word after the release, so only the reset itself tells that
  // word, which starts frame 0, from the reset cycles before it.
  assign frame_start_o = frame_start_q && rst_word_ni;
  assign word_frame_o  = frame_q;
  assign word_count_o  = word_q;

  // ---------------------------------------------------------------------------
  // Servo requests
  // ---------------------------------------------------------------------------

  logic pps_sync;
  logic pps_previous_q;
  logic pps_edge;

  elw_sync_2ff #(
      .WIDTH(1)
  ) u_pps_sync (
      .clk_i (clk_word_i),
      .rst_ni(rst_word_ni),
      .d_i   (pps_i),
      .q_o   (pps_sync)
  );

  assign pps_edge = pps_sync && !pps_previous_q;

  logic load_pending_q;
  logic [SEC_W-1:0] load_seconds_q;
  logic [NS_W-1:0] load_nanoseconds_q;
  logic load_apply;
  logic time_valid_q;
  logic [STEP_COUNT_W-1:0] step_count_q;
  logic signed [31:0] trim_q;
  logic signed [31:0] trim_next;
  logic [INCREMENT_W-1:0] increment_q;
  logic request_applied_q;

  // A load waits for the first PPS edge seen after the cycle of its request
  assign load_apply = pps_edge && load_pending_q;
  assign trim_next  = tod_trim_valid_i ? tod_trim_i : trim_q;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      pps_previous_q <= 1'b0;
      load_pending_q <= 1'b0;
      time_valid_q <= 1'b0;
      step_count_q <= '0;
      trim_q <= '0;
      increment_q <= NOMINAL_INCREMENT;
      request_applied_q <= 1'b0;
    end else begin
      pps_previous_q <= pps_sync;
      if (tod_load_valid_i) begin
        load_pending_q <= 1'b1;
      end else if (load_apply) begin
        load_pending_q <= 1'b0;
      end
      if (load_apply) begin
        time_valid_q <= 1'b1;
      end
      if (tod_step_valid_i) begin
        step_count_q <= step_count_q + 1'b1;
      end
      trim_q <= trim_next;
      increment_q <= INCREMENT_W'(signed'({1'b0, NOMINAL_INCREMENT}) + (INCREMENT_W + 1)'(trim_next));
      request_applied_q <= load_apply || tod_step_valid_i || tod_slew_valid_i;
    end
  end

  always_ff @(posedge clk_word_i) begin
    if (tod_load_valid_i) begin
      load_seconds_q <= tod_load_seconds_i;
      load_nanoseconds_q <= tod_load_nanoseconds_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Slew
  // ---------------------------------------------------------------------------

  logic signed [SLEW_COUNT_W-1:0] slew_count_q;
  logic slew_active;
  logic [SUM_W-1:0] slew_term;

  assign slew_active = (slew_count_q != '0);

  always_comb begin
    slew_term = '0;
    if (slew_active) begin
      slew_term = slew_count_q[SLEW_COUNT_W-1] ? -SUM_W'(SLEW_STEP_FRAC) : SUM_W'(SLEW_STEP_FRAC);
    end
  end

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      slew_count_q <= '0;
    end else if (tod_slew_valid_i) begin
      slew_count_q <= {tod_slew_ns_i, SLEW_SHIFT'(0)};
    end else if (slew_active) begin
      slew_count_q <= slew_count_q[SLEW_COUNT_W-1] ? slew_count_q + 1'b1 : slew_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Time of day
  // ---------------------------------------------------------------------------

  // The add is split over three stages for the word clock. fraction_q holds
  // the fraction of the current word, nanoseconds_q that of the word before
  // and seconds_q that of the word two back. Snapshots and PPS captures pick
  // each field up at its own stage, so what leaves the block is T(n) exactly.
  logic [FRAC_W-1:0] fraction_q;
  logic [SUM_W-1:0] fraction_sum;
  logic [2:0] carry_q;

  assign fraction_sum = SUM_W'(fraction_q) + SUM_W'(increment_q) + slew_term;

  // Split the step into whole seconds and nanoseconds
  logic signed [2:0] step_seconds;
  logic [NS_W-1:0] step_nanoseconds;
  logic signed [2:0] step_seconds_q;
  logic [NS_W-1:0] step_nanoseconds_q;

  always_comb begin
    step_seconds = -3'sd3;
    for (int k = -2; k <= 2; k++) begin
      if (34'(tod_step_ns_i) >= 34'(k) * NS_PER_SECOND_WIDE) begin
        step_seconds = step_seconds + 3'sd1;
      end
    end
    step_nanoseconds = NS_W'(34'(tod_step_ns_i) - 34'(step_seconds) * NS_PER_SECOND_WIDE);
  end

  // Carry the load down the stages
  logic load_first_q;
  logic load_second_q;
  logic [NS_W-1:0] load_first_nanoseconds_q;
  logic [SEC_W-1:0] load_first_seconds_q;
  logic [SEC_W-1:0] load_second_seconds_q;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      fraction_q <= '0;
      carry_q <= '0;
      step_seconds_q <= '0;
      step_nanoseconds_q <= '0;
      load_first_q <= 1'b0;
      load_second_q <= 1'b0;
    end else begin
      fraction_q <= load_apply ? '0 : fraction_sum[FRAC_W-1:0];
      carry_q <= fraction_sum[SUM_W-1:FRAC_W];
      step_seconds_q <= tod_step_valid_i ? step_seconds : '0;
      step_nanoseconds_q <= tod_step_valid_i ? step_nanoseconds : '0;
      load_first_q <= load_apply;
      load_second_q <= load_first_q;
    end
  end

  always_ff @(posedge clk_word_i) begin
    if (load_apply) begin
      load_first_nanoseconds_q <= load_nanoseconds_q;
      load_first_seconds_q <= load_seconds_q;
    end
    if (load_first_q) begin
      load_second_seconds_q <= load_first_seconds_q;
    end
  end

  // Add carry and step into nanoseconds, one word behind
  localparam int unsigned NS_SUM_W = NS_W + 2;

  logic [NS_SUM_W-1:0] nanoseconds_sum;
  logic [NS_SUM_W-1:0] nanoseconds_less_one;
  logic [NS_SUM_W-1:0] nanoseconds_less_two;
  logic [1:0] nanoseconds_overflow;
  logic [NS_W-1:0] nanoseconds_q;
  logic signed [3:0] seconds_carry_q;

  assign nanoseconds_sum = NS_SUM_W'(nanoseconds_q) + NS_SUM_W'(carry_q) +
      NS_SUM_W'(step_nanoseconds_q);
  assign nanoseconds_less_one = nanoseconds_sum - NS_SUM_W'(NS_PER_SECOND);
  assign nanoseconds_less_two = nanoseconds_sum - NS_SUM_W'(2 * NS_PER_SECOND);

  always_comb begin
    if (!nanoseconds_less_two[NS_SUM_W-1]) begin
      nanoseconds_overflow = 2'd2;
    end else if (!nanoseconds_less_one[NS_SUM_W-1]) begin
      nanoseconds_overflow = 2'd1;
    end else begin
      nanoseconds_overflow = 2'd0;
    end
  end

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      nanoseconds_q   <= '0;
      seconds_carry_q <= '0;
    end else begin
      if (load_first_q) begin
        nanoseconds_q <= load_first_nanoseconds_q;
      end else begin
        case (nanoseconds_overflow)
          2'd2: nanoseconds_q <= NS_W'(nanoseconds_less_two);
          2'd1: nanoseconds_q <= NS_W'(nanoseconds_less_one);
          default: nanoseconds_q <= NS_W'(nanoseconds_sum);
        endcase
      end
      seconds_carry_q <= 4'(step_seconds_q) + signed'({2'b0, nanoseconds_overflow});
    end
  end

  // Add the carry into seconds, two words behind
  logic [SEC_W-1:0] seconds_q;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      seconds_q <= '0;
    end else if (load_second_q) begin
      seconds_q <= load_second_seconds_q;
    end else begin
      seconds_q <= seconds_q + SEC_W'(seconds_carry_q);
    end
  end

  // ---------------------------------------------------------------------------
  // PPS capture
  // ---------------------------------------------------------------------------

  // Commit seconds, nanoseconds and count together, two words after the edge
  logic pps_first_q;
  logic pps_second_q;
  logic [NS_W-1:0] pps_stage_nanoseconds_q;
  logic [SEC_W-1:0] pps_seconds_q;
  logic [NS_W-1:0] pps_nanoseconds_q;
  logic [7:0] pps_count_q;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      pps_first_q <= 1'b0;
      pps_second_q <= 1'b0;
      pps_stage_nanoseconds_q <= '0;
      pps_seconds_q <= '0;
      pps_nanoseconds_q <= '0;
      pps_count_q <= '0;
    end else begin
      pps_first_q  <= pps_edge;
      pps_second_q <= pps_first_q;
      if (pps_first_q) begin
        pps_stage_nanoseconds_q <= nanoseconds_q;
      end
      if (pps_second_q) begin
        pps_seconds_q <= seconds_q;
        pps_nanoseconds_q <= pps_stage_nanoseconds_q;
        pps_count_q <= pps_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot assembly
  // ---------------------------------------------------------------------------

  // A snapshot named word n takes the counters in n, nanoseconds in n + 1
  // and seconds with the PPS capture in n + 2. By then the capture holds
  // every edge seen before word n.
  logic snapshot_take;
  logic first_valid_q;
  logic first_mark_q;
  snapshot_t first_q;
  logic second_valid_q;
  logic second_mark_q;
  snapshot_t second_q;
  snapshot_t taken;
  snapshot_t completed;
  snapshot_t assembled;

  assign snapshot_take = frame_start_q || request_applied_q;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      first_valid_q  <= 1'b0;
      first_mark_q   <= 1'b0;
      second_valid_q <= 1'b0;
      second_mark_q  <= 1'b0;
    end else begin
      first_valid_q  <= snapshot_take;
      first_mark_q   <= snapshot_take && request_applied_q;
      second_valid_q <= first_valid_q;
      second_mark_q  <= first_mark_q;
    end
  end

  always_comb begin
    taken = '0;
    taken.valid = time_valid_q;
    taken.step_count = step_count_q;
    taken.frame = frame_q;
    taken.word = word_q;
    taken.trim = trim_q;
    completed = first_q;
    completed.nanoseconds = nanoseconds_q;
    assembled = second_q;
    assembled.seconds = seconds_q;
    assembled.pps_seconds = pps_seconds_q;
    assembled.pps_nanoseconds = pps_nanoseconds_q;
    assembled.pps_count = pps_count_q;
  end

  always_ff @(posedge clk_word_i) begin
    if (snapshot_take) begin
      first_q <= taken;
    end
    if (first_valid_q) begin
      second_q <= completed;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing to the core
  // ---------------------------------------------------------------------------

  // Keep the newest snapshot while an older one crosses
  logic pending_valid_q;
  logic pending_mark_q;
  snapshot_t pending_q;
  logic snapshot_ready;
  logic snapshot_accept;
  logic flight_mark_q;
  logic step_pending_word;

  assign snapshot_accept = pending_valid_q && snapshot_ready;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      pending_valid_q <= 1'b0;
      pending_mark_q  <= 1'b0;
      flight_mark_q   <= 1'b0;
    end else begin
      if (second_valid_q) begin
        pending_valid_q <= 1'b1;
        pending_mark_q  <= second_mark_q || (pending_mark_q && !snapshot_accept);
      end else if (snapshot_accept) begin
        pending_valid_q <= 1'b0;
        pending_mark_q  <= 1'b0;
      end
      if (snapshot_accept) begin
        flight_mark_q <= pending_mark_q;
      end else if (snapshot_ready) begin
        flight_mark_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_word_i) begin
    if (second_valid_q) begin
      pending_q <= assembled;
    end
  end

  // Hold step_pending from the request until the crossing has completed
  assign step_pending_word = request_applied_q || first_mark_q || second_mark_q ||
      pending_mark_q || flight_mark_q;

  elw_sync_bundle #(
      .WIDTH($bits(snapshot_t))
  ) u_snapshot_sync (
      .src_clk_i  (clk_word_i),
      .src_rst_ni (rst_word_ni),
      .src_valid_i(pending_valid_q),
      .src_ready_o(snapshot_ready),
      .src_data_i (pending_q),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_ni),
      .dst_valid_o(snapshot_update_o),
      .dst_data_o (snapshot_o)
  );

  // Hold each frame start until the tick crossing takes it
  logic   tick_pending_q;
  frame_t tick_frame_q;
  logic   tick_ready;

  always_ff @(posedge clk_word_i or negedge rst_word_ni) begin
    if (!rst_word_ni) begin
      tick_pending_q <= 1'b0;
      tick_frame_q   <= '0;
    end else if (frame_start_q) begin
      tick_pending_q <= 1'b1;
      tick_frame_q   <= frame_q;
    end else if (tick_ready) begin
      tick_pending_q <= 1'b0;
    end
  end

  elw_sync_bundle #(
      .WIDTH(FRAME_W)
  ) u_tick_sync (
      .src_clk_i  (clk_word_i),
      .src_rst_ni (rst_word_ni),
      .src_valid_i(tick_pending_q),
      .src_ready_o(tick_ready),
      .src_data_i (tick_frame_q),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_ni),
      .dst_valid_o(frame_tick_o),
      .dst_data_o (tick_frame_o)
  );

  elw_sync_2ff #(
      .WIDTH(1)
  ) u_step_pending_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (step_pending_word),
      .q_o   (step_pending_o)
  );

  elw_sync_2ff #(
      .WIDTH(1)
  ) u_word_up_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (rst_word_ni),
      .q_o   (word_up_o)
  );

  // ---------------------------------------------------------------------------
  // Core side status and events
  // ---------------------------------------------------------------------------

  // Ignore the rise of word_up_o while its synchronizer refills after a core
  // reset, so only a word domain that comes up under a running core restarts
  // the timeline.
  logic [1:0] core_settle_q;
  logic core_settled;
  logic word_up_seen_q;
  logic restart_q;
  logic live_q;
  rframe_t current_frame_q;
  logic [STEP_COUNT_W-1:0] last_step_q;
  logic step_primed_q;
  logic step_raise;
  logic step_waiting_q;
  logic [STEP_COUNT_W-1:0] step_event_count_q;
  event_t event_q;

  assign core_settled = (core_settle_q == 2'd3);
  assign step_raise = snapshot_update_o && step_primed_q && (snapshot_o.step_count != last_step_q);

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      core_settle_q <= '0;
      word_up_seen_q <= 1'b0;
      restart_q <= 1'b0;
      live_q <= 1'b0;
      current_frame_q <= '0;
      last_step_q <= '0;
      step_primed_q <= 1'b0;
      step_waiting_q <= 1'b0;
      step_event_count_q <= '0;
      event_q <= '0;
    end else begin
      if (!core_settled) begin
        core_settle_q <= core_settle_q + 2'd1;
      end
      word_up_seen_q <= word_up_o;
      restart_q <= core_settled && word_up_o && !word_up_seen_q;

      // Open the timeline only after the restart of a rising word_up_o. The
      // clock-crossing FIFOs leave reset through their own synchronizers, a
      // cycle before word_up_o at worst, so nothing gated by this crosses early.
      live_q <= word_up_o && word_up_seen_q && !restart_q;

      // Track the frame and the step count seen by the core
      if (restart_q) begin
        current_frame_q <= '0;
        last_step_q <= '0;
        step_primed_q <= 1'b1;
      end else if (frame_tick_o) begin
        current_frame_q <= tick_frame_o[RFRAME_W-1:0];
      end
      if (snapshot_update_o) begin
        last_step_q   <= snapshot_o.step_count;
        step_primed_q <= 1'b1;
      end
      if (step_raise) begin
        step_event_count_q <= snapshot_o.step_count;
      end

      // Raise one event per cycle, a restart first
      event_q <= '0;
      if (restart_q) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_TIMELINE_RESTART;
        event_q.frame <= '0;
        step_waiting_q <= step_waiting_q || step_raise;
      end else if (step_waiting_q || step_raise) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_TIME_STEP;
        event_q.id <= EVENT_ID_W'(step_raise ? snapshot_o.step_count : step_event_count_q);
        event_q.frame <= current_frame_q;
        step_waiting_q <= 1'b0;
      end
    end
  end

  assign timeline_restart_o = restart_q;
  assign timeline_live_o = live_q;
  assign event_o = event_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ELW_ASSERT_F(word_in_range, clk_word_i, rst_word_ni, word_q <= LAST_WORD)
  `ELW_ASSERT_F(nanoseconds_in_range, clk_word_i, rst_word_ni, nanoseconds_q < NS_PER_SECOND)
  `ELW_ASSERT_F(tick_never_lost, clk_word_i, rst_word_ni, !(frame_start_q && tick_pending_q))
  `ELW_ASSERT(restart_single, clk_core_i, rst_core_ni, restart_q |=> !restart_q)

endmodule
