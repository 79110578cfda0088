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

    // Status per buffer after this cycle's events but its commit, and the commit
    output logic   [1:0] normal_o,
    output logic   [1:0] fallback_o,
    output logic   [1:0] lost_o,
    output logic   [1:0] done_o,
    output logic   [1:0] committed_o,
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

  logic [DEADLINE_W-1:0] age_d;
  logic deadline_reached_q;

  // Compare the next age with the deadline a cycle ahead, so the status logic
  // starts from a flop. MAP_DEADLINE changes only at a tick, after the live
  // frame's deadline has passed, so the early compare sees the same value.
  assign deadline_hit = live_q && !deadline_done_q && deadline_reached_q;

  always_comb begin
    age_d = age_q;
    if (age_q != '1) begin
      age_d = age_q + 1'b1;
    end
    if (build_start_i) begin
      age_d = DEADLINE_W'(1);
    end
  end

  // Apply deadline, tick, build start and restart, and fold the commit in
  // last, because it comes from the framer's ready late in the cycle. A commit
  // wins over the deadline and the tick of its cycle, so a beat accepted then
  // still commits its map, but not over a build start or a restart.
  frame_status_e status_u[2];
  logic [1:0] commit_hit;

  always_comb begin
    status_u = status_q;
    overrun  = 1'b0;
    lost_now = 1'b0;

    if (deadline_hit && status_u[live_buffer_q] == FRAME_LIVE) begin
      if (built_i[live_buffer_q]) begin
        status_u[live_buffer_q] = FRAME_FALLBACK;
      end else begin
        status_u[live_buffer_q] = FRAME_LOST;
        overrun = 1'b1;
        lost_now = 1'b1;
      end
    end

    if (frame_tick_i && live_q &&
        (status_u[live_buffer_q] == FRAME_LIVE || status_u[live_buffer_q] == FRAME_FALLBACK)) begin
      status_u[live_buffer_q] = FRAME_LOST;
      lost_now = 1'b1;
    end

    if (commit_beat_i && commit_buffer_i == live_buffer_q) begin
      overrun  = 1'b0;
      lost_now = 1'b0;
    end

    if (build_start_i) begin
      status_u[build_buffer_i] = FRAME_LIVE;
    end

    if (timeline_restart_i) begin
      status_u[0] = FRAME_NONE;
      status_u[1] = FRAME_NONE;
      overrun = 1'b0;
      lost_now = 1'b0;
    end

    for (int b = 0; b < 2; b++) begin
      commit_hit[b] = commit_beat_i && (commit_buffer_i == 1'(b)) &&
          !(build_start_i && build_buffer_i == 1'(b)) && !timeline_restart_i;
      status_d[b] = commit_hit[b] ? FRAME_DONE : status_u[b];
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
      deadline_reached_q <= 1'b0;
      deadline_done_q <= 1'b0;
    end else begin
      status_q <= status_d;

      age_q <= age_d;
      deadline_reached_q <= (age_d >= map_deadline_i);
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
      normal_o[b] = (status_u[b] == FRAME_LIVE);
      fallback_o[b] = (status_u[b] == FRAME_FALLBACK);
      lost_o[b] = (status_u[b] == FRAME_LOST);
      done_o[b] = (status_u[b] == FRAME_DONE);
      committed_o[b] = commit_hit[b];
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
