// Occurrence compare

module elw_cts_occurrence
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    localparam int unsigned WORDS_W = LEN_W + 1,
    localparam int unsigned LIMIT_W = 19,
    localparam int unsigned ROW_W   = BOOKING_HORIZON * LEN_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Booked words of every region slot of the queue, one lane per frame
    input logic         [               ROW_W-1:0] row_i         [FH_REGIONS_PER_QUEUE],
    /* verilator lint_off UNUSEDSIGNAL */
    // ONU and head play no part in the compare
    input region_desc_t                            desc_i        [FH_REGIONS_PER_QUEUE],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [FH_REGIONS_PER_QUEUE-1:0] region_valid_i,

    // Frames frame_i + k + 1, for k from 0 to 15
    /* verilator lint_off UNUSEDSIGNAL */
    // Lanes and phases use the low seven frame bits only
    input frame_t                                    frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [BOOKING_HORIZON-1:0]              eligible_i,
    input logic   [BOOKING_HORIZON-1:0]              limit_none_i,
    input logic   [BOOKING_HORIZON-1:0]              limit_open_i,
    input logic   [                3:0][LIMIT_W-1:0] deadline_limit_i,
    input logic   [                1:0]              limit_index_i   [     BOOKING_HORIZON],
    input logic   [BOOKING_HORIZON-1:0]              blocked_i       [FH_REGIONS_PER_QUEUE],
    input logic   [        WORDS_W-1:0]              words_i,

    // Fits and is free of every slice, fits but is blocked, ends in time
    output logic [BOOKING_HORIZON-1:0] open_o  [FH_REGIONS_PER_QUEUE],
    output logic [BOOKING_HORIZON-1:0] shut_o  [FH_REGIONS_PER_QUEUE],
    output logic [BOOKING_HORIZON-1:0] timely_o[FH_REGIONS_PER_QUEUE]
);

  `include "elw_assert.svh"

  localparam int unsigned LANE_W = $clog2(BOOKING_HORIZON);
  localparam int unsigned LEFT_W = LIMIT_W + 1;

  // Booked words that still leave room, and that still end by each of the
  // request's four limits. Comparing the booked words with these keeps the
  // adders on the descriptor read, off the row read.
  logic signed [LEFT_W-1:0] room_left [FH_REGIONS_PER_QUEUE];
  logic signed [LEFT_W-1:0] reach_left[FH_REGIONS_PER_QUEUE] [4];

  for (genvar r = 0; r < FH_REGIONS_PER_QUEUE; r++) begin : g_left
    assign room_left[r] = $signed(LEFT_W'(desc_i[r].length)) - $signed(LEFT_W'(words_i));
    for (genvar j = 0; j < 4; j++) begin : g_limit
      assign reach_left[r][j] = LEFT_W'($signed(
          deadline_limit_i[j]
      )) - $signed(
          LEFT_W'(desc_i[r].offset)
      );
    end
  end

  for (genvar k = 0; k < BOOKING_HORIZON; k++) begin : g_frame
    logic [PHASE_W-1:0] frame_bits;
    logic [ LANE_W-1:0] lane;

    assign frame_bits = frame_i[PHASE_W-1:0] + PHASE_W'(k + 1);
    assign lane = frame_bits[LANE_W-1:0];

    for (genvar r = 0; r < FH_REGIONS_PER_QUEUE; r++) begin : g_region
      logic signed [LEFT_W-1:0] booked;
      logic [PHASE_W-1:0] mask;
      logic occurs;
      logic room;
      logic in_time;
      logic blocked;
      logic present;

      // Compare one occurrence
      assign booked = $signed(LEFT_W'(row_i[r][lane*LEN_W+:LEN_W]));
      assign mask = PHASE_W'((1 << desc_i[r].period_log2) - 1);
      assign occurs = ((frame_bits ^ desc_i[r].phase) & mask) == '0;
      assign room = booked <= room_left[r];
      assign in_time = limit_open_i[k] ||
          (!limit_none_i[k] && (booked <= reach_left[r][limit_index_i[k]]));
      assign blocked = blocked_i[r][k];
      assign present = region_valid_i[r] && occurs && eligible_i[k];

      assign open_o[r][k] = present && room && in_time && !blocked;
      assign shut_o[r][k] = present && room && in_time && blocked;
      assign timely_o[r][k] = present && in_time;

      `ELW_ASSERT(open_is_timely, clk_i, rst_ni, open_o[r][k] |-> timely_o[r][k])
    end
  end

endmodule
