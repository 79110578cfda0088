// Allocator quiet frames ahead

module elw_dba_ahead
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame schedule
    input logic   build_start_i,
    input frame_t build_frame_i,
    input logic   timeline_restart_i,

    // Planned slices of each channel, one frame per beat
    input logic         [NUM_CHANNELS-1:0] window_plan_valid_i,
    input window_plan_t                    window_plan_i      [NUM_CHANNELS],

    // Advance of the pass, taken at its start
    input  logic                         sample_i,
    input  logic [                  1:0] interval_log2_i,
    output logic [NUM_CHANNELS-1:0][2:0] advance_o,

    // Quiet frames T to T + 8 for the assured holds of equalization
    output logic [NUM_CHANNELS-1:0][8:0] quiet_o
);

  `include "elw_assert.svh"

  // Bit j of a channel's map stands for frame base + j. Plans reach 22 frames past the build.
  localparam int unsigned AHEAD = 32;
  localparam int unsigned AHEAD_W = $clog2(AHEAD);

  frame_t base_q;
  logic started_q;
  logic [NUM_CHANNELS-1:0][AHEAD-1:0] quiet_q;
  logic [NUM_CHANNELS-1:0] beat_valid_q;
  frame_t beat_offset_q[NUM_CHANNELS];
  logic following;

  assign following = started_q && (build_frame_i == base_q + 1'b1);

  // Register each beat's distance from the build frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        beat_valid_q[c] <= window_plan_valid_i[c] &&
            ((window_plan_i[c].slices.tail_end != '0) || window_plan_i[c].slices.open.valid);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      beat_offset_q[c] <= window_plan_i[c].frame - base_q;
    end
  end

  // Move the map one frame per build, and forget it when the frame count starts again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      started_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (beat_valid_q[c] && (beat_offset_q[c] < frame_t'(AHEAD))) begin
          quiet_q[c][AHEAD_W'(beat_offset_q[c])] <= 1'b1;
        end
      end
      if (build_start_i) begin
        base_q <= build_frame_i;
        started_q <= 1'b1;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          quiet_q[c] <= following ? quiet_q[c] >> 1 : '0;
        end
      end
      if (timeline_restart_i) begin
        started_q <= 1'b0;
        quiet_q <= '0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_quiet
    assign quiet_o[c] = quiet_q[c][8:0];
  end : g_quiet

  // Count the quiet frames T + k, T + 2k and on, up to 8 / k - 1 of them, and scale by k
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_o <= '0;
    end else if (sample_i) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [2:0] count;
        logic run;
        count = '0;
        run = 1'b1;
        unique case (interval_log2_i)
          2'd0: begin
            for (int j = 1; j <= 7; j++) begin
              run = run && quiet_q[c][j];
              if (run) count = 3'(j);
            end
          end
          2'd1: begin
            for (int j = 1; j <= 3; j++) begin
              run = run && quiet_q[c][2*j];
              if (run) count = 3'(2 * j);
            end
          end
          2'd2: begin
            count = quiet_q[c][4] ? 3'd4 : 3'd0;
          end
          default: begin
            count = '0;
          end
        endcase
        advance_o[c] <= count;
      end
    end
  end

  `ELW_ASSERT(plan_not_at_start, clk_i, rst_ni,
              (|beat_valid_q) |-> !(build_start_i || $past(build_start_i)))

  // Equalization reads bits 0 to 8 during the build, which no plan of the build may touch
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_near_check
    `ELW_ASSERT(plan_not_near, clk_i, rst_ni,
                (beat_valid_q[c] && !build_start_i) |-> (beat_offset_q[c] > frame_t'(8)))
  end : g_near_check

endmodule
