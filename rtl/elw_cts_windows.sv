// Planned quiet slices

module elw_cts_windows
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   timeline_restart_i,
    input frame_t rx_frame_i,

    // Plans from the equalization units, the whole slices of one frame per beat
    input logic         [NUM_CHANNELS-1:0] window_plan_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bounds of the slices matter here, and the frame is stamped by
    // its low bits
    input window_plan_t                    window_plan_i      [NUM_CHANNELS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Slices of frame_i - 1, frame_i and frame_i + 1, in that order
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t        frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output frame_slices_t slices_o[NUM_CHANNELS][3]
);

  `include "elw_assert.svh"

  // Entries indexed by the low frame bits hold every plan from the receiver frame on
  localparam int unsigned ENTRIES = PLAN_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned STAMP_W = 4;
  localparam int unsigned FRAME_TAG_W = INDEX_W + STAMP_W;

  logic [ENTRIES-1:0] valid_q[NUM_CHANNELS];
  logic [STAMP_W-1:0] stamp_q[NUM_CHANNELS][ENTRIES];
  word_t tail_end_q[NUM_CHANNELS][ENTRIES];
  logic [ENTRIES-1:0] open_valid_q[NUM_CHANNELS];
  word_t open_start_q[NUM_CHANNELS][ENTRIES];
  word_t open_end_q[NUM_CHANNELS][ENTRIES];
  frame_t rx_frame_q;
  logic frame_moved;
  logic [INDEX_W-1:0] passed_index;

  assign frame_moved  = rx_frame_i != rx_frame_q;
  assign passed_index = INDEX_W'(rx_frame_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_frame_q <= '0;
    end else begin
      rx_frame_q <= rx_frame_i;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel

    logic [INDEX_W-1:0] write_index;

    assign write_index = window_plan_i[c].frame[INDEX_W-1:0];

    // Store a plan and forget the frame that has ended
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[c] <= '0;
      end else if (timeline_restart_i) begin
        valid_q[c] <= '0;
      end else begin
        if (frame_moved) begin
          valid_q[c][passed_index] <= 1'b0;
        end
        if (window_plan_valid_i[c]) begin
          valid_q[c][write_index] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (window_plan_valid_i[c]) begin
        stamp_q[c][write_index] <= window_plan_i[c].frame[FRAME_TAG_W-1:INDEX_W];
        tail_end_q[c][write_index] <= window_plan_i[c].slices.tail_end;
        open_valid_q[c][write_index] <= window_plan_i[c].slices.open.valid;
        open_start_q[c][write_index] <= window_plan_i[c].slices.open.start;
        open_end_q[c][write_index] <= window_plan_i[c].slices.open_end;
      end
    end

    // Look up the frame of the pass and its neighbours
    for (genvar n = 0; n < 3; n++) begin : g_neighbour
      logic [FRAME_TAG_W-1:0] frame;
      logic [INDEX_W-1:0] index;
      logic known;

      assign frame = frame_i[FRAME_TAG_W-1:0] + FRAME_TAG_W'(n) - FRAME_TAG_W'(1);
      assign index = frame[INDEX_W-1:0];
      assign known = valid_q[c][index] && (stamp_q[c][index] == frame[FRAME_TAG_W-1:INDEX_W]);

      always_comb begin
        slices_o[c][n] = '0;
        if (known) begin
          slices_o[c][n].tail_end   = tail_end_q[c][index];
          slices_o[c][n].open.valid = open_valid_q[c][index];
          slices_o[c][n].open.start = open_start_q[c][index];
          slices_o[c][n].open_end   = open_end_q[c][index];
        end
      end
    end

    `ELW_ASSERT(plan_ahead, clk_i, rst_ni,
                window_plan_valid_i[c] |-> (window_plan_i[c].frame - rx_frame_i) < 32'(ENTRIES - 1))
    `ELW_ASSERT(open_after_tail, clk_i, rst_ni,
                (window_plan_valid_i[c] && window_plan_i[c].slices.open.valid) |->
                ((window_plan_i[c].slices.open.start >= window_plan_i[c].slices.tail_end) &&
                 (window_plan_i[c].slices.open_end > window_plan_i[c].slices.open.start) &&
                 (32'(window_plan_i[c].slices.open_end) <= WORDS_PER_FRAME)))
  end

endmodule
