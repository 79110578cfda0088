// Map deadline and frame status

module elw_map_track
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Frame schedule
    input logic   [DEADLINE_W-1:0] map_deadline_i,
    input logic                    frame_tick_i,
    input logic                    timeline_restart_i,
    input logic                    build_start_i,
    input frame_t                  build_frame_i,
    input logic                    build_buffer_i,
    input logic   [           1:0] built_i,

    // Last beat of a map accepted
    input logic commit_beat_i,
    input logic commit_buffer_i,

    // Status per buffer after this cycle's events
    output logic   [1:0] normal_o,
    output logic   [1:0] fallback_o,
    output logic   [1:0] lost_o,
    output logic   [1:0] done_o,
    output logic   [1:0] aged_o,
    output frame_t       frame_o      [2],
    output logic         live_buffer_o,
    output logic         lost_now_o,
    output logic         overrun_o
);

  `include "elw_assert.svh"

  typedef enum logic [2:0] {
    FRAME_NONE,
    FRAME_LIVE,
    FRAME_FALLBACK,
    FRAME_LOST,
    FRAME_DONE
  } frame_status_e;

  frame_status_e status_q[2];
  frame_status_e status_d[2];
  frame_t frame_q[2];
  logic [1:0] aged_q;
  logic live_q;
  logic live_buffer_q;
  logic [DEADLINE_W-1:0] age_q;
  logic deadline_done_q;
  logic deadline_hit;
  logic overrun;
  logic lost_now;

  assign deadline_hit = live_q && !deadline_done_q && (age_q >= map_deadline_i);

  // Apply commit, deadline and tick in that order, so a beat accepted in the
  // deadline or tick cycle still commits its map
  always_comb begin
    status_d = status_q;
    overrun  = 1'b0;
    lost_now = 1'b0;

    if (commit_beat_i) begin
      status_d[commit_buffer_i] = FRAME_DONE;
    end

    if (deadline_hit && status_d[live_buffer_q] == FRAME_LIVE) begin
      if (built_i[live_buffer_q]) begin
        status_d[live_buffer_q] = FRAME_FALLBACK;
      end else begin
        status_d[live_buffer_q] = FRAME_LOST;
        overrun = 1'b1;
        lost_now = 1'b1;
      end
    end

    if (frame_tick_i && live_q &&
        (status_d[live_buffer_q] == FRAME_LIVE || status_d[live_buffer_q] == FRAME_FALLBACK)) begin
      status_d[live_buffer_q] = FRAME_LOST;
      lost_now = 1'b1;
    end

    if (build_start_i) begin
      status_d[build_buffer_i] = FRAME_LIVE;
    end

    if (timeline_restart_i) begin
      status_d[0] = FRAME_NONE;
      status_d[1] = FRAME_NONE;
      overrun = 1'b0;
      lost_now = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q[0] <= FRAME_NONE;
      status_q[1] <= FRAME_NONE;
      aged_q <= '0;
      live_q <= 1'b0;
      live_buffer_q <= 1'b0;
      age_q <= '0;
      deadline_done_q <= 1'b0;
    end else begin
      status_q <= status_d;

      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (deadline_hit) begin
        deadline_done_q <= 1'b1;
      end
      if (frame_tick_i && live_q) begin
        live_q <= 1'b0;
        aged_q[live_buffer_q] <= 1'b1;
      end

      // Count the deadline from the build start
      if (build_start_i) begin
        live_q <= 1'b1;
        live_buffer_q <= build_buffer_i;
        aged_q[build_buffer_i] <= 1'b0;
        age_q <= DEADLINE_W'(1);
        deadline_done_q <= 1'b0;
      end

      if (timeline_restart_i) begin
        live_q <= 1'b0;
        aged_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (build_start_i) begin
      frame_q[build_buffer_i] <= build_frame_i;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      normal_o[b] = (status_d[b] == FRAME_LIVE);
      fallback_o[b] = (status_d[b] == FRAME_FALLBACK);
      lost_o[b] = (status_d[b] == FRAME_LOST);
      done_o[b] = (status_d[b] == FRAME_DONE);
    end
  end

  assign aged_o = aged_q;
  assign frame_o = frame_q;
  assign live_buffer_o = live_buffer_q;
  assign lost_now_o = lost_now;
  assign overrun_o = overrun;

  // A frame that has seen the next tick never waits for the framer again
  `ELW_ASSERT_F(progress_0, clk_i, rst_ni,
                !(aged_q[0] && (status_q[0] == FRAME_LIVE || status_q[0] == FRAME_FALLBACK)))
  `ELW_ASSERT_F(progress_1, clk_i, rst_ni,
                !(aged_q[1] && (status_q[1] == FRAME_LIVE || status_q[1] == FRAME_FALLBACK)))

  `ELW_ASSERT(commit_from_live, clk_i, rst_ni, commit_beat_i |-> (commit_buffer_i == live_buffer_q))
  `ELW_ASSERT(build_start_free, clk_i, rst_ni, build_start_i |-> !live_q)

endmodule
