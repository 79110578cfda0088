// Planned quiet windows

module elw_cts_windows
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   timeline_restart_i,
    input frame_t rx_frame_i,

    // Plans from the equalization units
    input logic         [NUM_CHANNELS-1:0] window_plan_valid_i,
    input window_plan_t                    window_plan_i      [NUM_CHANNELS],

    // Windows of the frames after frame_i, bit k for frame_i + k + 1
    /* verilator lint_off UNUSEDSIGNAL */
    // Plans are indexed and stamped by the low nine frame bits only
    input  frame_t                       frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   [BOOKING_HORIZON-1:0] window_valid_o[NUM_CHANNELS],
    output word_t                        window_start_o[NUM_CHANNELS][BOOKING_HORIZON],
    output logic   [           WORD_W:0] window_end_o  [NUM_CHANNELS][BOOKING_HORIZON]
);

  `include "elw_assert.svh"

  // Plans reach at most 24 frames ahead, so 32 entries indexed by the low
  // frame bits hold every plan that a booking can see.
  localparam int unsigned ENTRIES = 32;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned STAMP_W = 4;

  logic [ENTRIES-1:0] valid_q[NUM_CHANNELS];
  logic [STAMP_W-1:0] stamp_q[NUM_CHANNELS][ENTRIES];
  word_t start_q[NUM_CHANNELS][ENTRIES];
  logic [WORD_W:0] end_q[NUM_CHANNELS][ENTRIES];
  frame_t rx_frame_q;
  logic frame_moved;

  assign frame_moved = rx_frame_i != rx_frame_q;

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

    // Store a plan and forget the entry of the frame that has begun
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[c] <= '0;
      end else if (timeline_restart_i) begin
        valid_q[c] <= '0;
      end else begin
        if (frame_moved) begin
          valid_q[c][rx_frame_i[INDEX_W-1:0]] <= 1'b0;
        end
        if (window_plan_valid_i[c]) begin
          valid_q[c][write_index] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (window_plan_valid_i[c]) begin
        stamp_q[c][write_index] <= window_plan_i[c].frame[INDEX_W+STAMP_W-1:INDEX_W];
        start_q[c][write_index] <= window_plan_i[c].slices.open.start;
        end_q[c][write_index]   <= {1'b0, window_plan_i[c].slices.open_end};
      end
    end

    // Look up the sixteen frames ahead
    for (genvar k = 0; k < BOOKING_HORIZON; k++) begin : g_ahead
      logic [INDEX_W+STAMP_W-1:0] frame;
      logic [INDEX_W-1:0] index;

      assign frame = frame_i[INDEX_W+STAMP_W-1:0] + (INDEX_W + STAMP_W)'(k + 1);
      assign index = frame[INDEX_W-1:0];
      assign window_valid_o[c][k] = valid_q[c][index] &&
          (stamp_q[c][index] == frame[INDEX_W+STAMP_W-1:INDEX_W]);
      assign window_start_o[c][k] = start_q[c][index];
      assign window_end_o[c][k] = end_q[c][index];
    end

    `ELW_ASSERT(plan_ahead, clk_i, rst_ni,
                window_plan_valid_i[c] |-> (window_plan_i[c].frame - rx_frame_i) < 32'(ENTRIES))
  end

endmodule
