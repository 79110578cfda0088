// Booking limits of the frames ahead

module elw_cts_limits
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Frames ahead of the receiver frame at issue: the request's deadline
    // frame, the seal pointer and the last frame held in the booking lanes
    input frame_t                    deadline_ahead_i,
    input logic   [NUM_CHANNELS-1:0] seal_known_i,
    input frame_t                    seal_ahead_i    [NUM_CHANNELS],
    input logic   [NUM_CHANNELS-1:0] base_known_i,
    input frame_t                    last_ahead_i    [NUM_CHANNELS],

    // First frame closed to booking by an accepted commit, frames ahead
    input logic   commit_limit_valid_i,
    input frame_t commit_limit_ahead_i,

    // Bit k for the receiver frame plus k + 1
    output logic [BOOKING_HORIZON-1:0] limit_none_o,
    output logic [BOOKING_HORIZON-1:0] limit_open_o,
    output logic [                1:0] limit_index_o[BOOKING_HORIZON],
    output logic [BOOKING_HORIZON-1:0] eligible_o   [   NUM_CHANNELS]
);

  `include "elw_assert.svh"

  localparam int unsigned LANES = BOOKING_HORIZON;

  logic signed [5:0] deadline_ahead;

  // Pick the request's limit for each frame ahead. The request's four limits
  // cover a booking zero to three frames before the deadline frame, and any
  // earlier frame ends in time whatever is booked in it.
  always_comb begin
    frame_t distance;
    logic signed [5:0] gap;

    distance = deadline_ahead_i;
    if (distance[FRAME_W-1]) begin
      deadline_ahead = -6'sd1;
    end else if (distance > 32'd20) begin
      deadline_ahead = 6'sd20;
    end else begin
      deadline_ahead = 6'(distance);
    end

    for (int k = 0; k < LANES; k++) begin
      gap = deadline_ahead - 6'(k + 1);
      limit_none_o[k] = gap < 0;
      limit_open_o[k] = gap > 6'sd3;
      limit_index_o[k] = gap[1:0];
    end
  end

  // Keep frames after the seal pointer, inside the lanes held for the channel
  // and before the effective frame of an accepted commit
  always_comb begin
    frame_t lower;
    frame_t upper;
    frame_t closed;
    logic signed [5:0] lower_ahead;
    logic signed [5:0] upper_ahead;
    logic signed [5:0] closed_ahead;

    closed = commit_limit_ahead_i;
    closed_ahead = !commit_limit_valid_i ? 6'sd18 : closed[FRAME_W-1] ? -6'sd1 :
        (closed > 32'd17) ? 6'sd18 : 6'(closed);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lower = seal_ahead_i[c];
      upper = last_ahead_i[c];
      lower_ahead = lower[FRAME_W-1] ? -6'sd1 : (lower > 32'd17) ? 6'sd17 : 6'(lower);
      upper_ahead = upper[FRAME_W-1] ? -6'sd1 : (upper > 32'd17) ? 6'sd17 : 6'(upper);
      for (int k = 0; k < LANES; k++) begin
        eligible_o[c][k] = seal_known_i[c] && base_known_i[c] && (6'sd1 + 6'(k) > lower_ahead) &&
            (6'sd1 + 6'(k) <= upper_ahead) && (6'sd1 + 6'(k) < closed_ahead);
      end
    end
  end

  `ELW_ASSERT(open_after_none, clk_i, rst_ni, (limit_open_o & limit_none_o) == '0)

endmodule
