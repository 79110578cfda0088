// Admission decision and row write

module elw_cts_decide
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned WORDS_W      = LEN_W + 1,
    localparam int unsigned REGION_W     = $clog2(FH_REGIONS_PER_QUEUE),
    localparam int unsigned LANE_W       = $clog2(BOOKING_HORIZON),
    localparam int unsigned ROW_W        = BOOKING_HORIZON * LEN_W,
    localparam int unsigned CANDIDATES   = NUM_CHANNELS * FH_REGIONS_PER_QUEUE,
    localparam int unsigned HEADROOM_W   = WORDS_W + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Request in its decision cycle
    input logic                                  request_i,
    input verdict_reason_e                       reason_i,
    input logic            [        WORDS_W-1:0] words_i,
    input rframe_t                               frame_i,
    input logic            [BOOKING_HORIZON-1:0] open_i      [CANDIDATES],
    input word_t                                 offset_i    [CANDIDATES],
    input logic                                  shut_any_i,
    input logic                                  timely_any_i,
    input logic            [     CANDIDATES-1:0] beats_i     [CANDIDATES],
    input logic signed     [     HEADROOM_W-1:0] headroom_i,
    input logic signed     [     HEADROOM_W-1:0] need_i,
    input logic            [   NUM_CHANNELS-1:0] sealed_i,
    input logic                                  stale_i,

    // Sweep in its write cycle
    input logic                            sweep_i,
    input logic                            sweep_channel_i,
    input logic [FH_REGIONS_PER_QUEUE-1:0] sweep_regions_i,
    input logic [     BOOKING_HORIZON-1:0] sweep_clear_i,

    // Rows read for the operation, with the previous write applied
    input logic [ROW_W-1:0] row_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // Decision
    output logic                           admit_o,
    output logic                           retry_o,
    output verdict_reason_e                reason_o,
    output logic                           channel_o,
    output logic            [REGION_W-1:0] region_o,
    output logic            [  LANE_W-1:0] lane_o,
    output rframe_t                        frame_o,
    output word_t                          offset_o,
    output len_t                           booked_o,
    output len_t                           filled_o,

    // Row writes
    output logic [FH_REGIONS_PER_QUEUE-1:0] write_o[NUM_CHANNELS],
    output logic [               ROW_W-1:0] wdata_o[NUM_CHANNELS][FH_REGIONS_PER_QUEUE]
);

  `include "elw_assert.svh"

  localparam int unsigned REGIONS = FH_REGIONS_PER_QUEUE;
  localparam int unsigned LANES = BOOKING_HORIZON;
  localparam int unsigned CANDIDATE_W = $clog2(CANDIDATES);

  logic found;
  logic [LANE_W-1:0] ahead;
  logic [CANDIDATE_W-1:0] winner;
  logic raced;
  len_t filled[CANDIDATES];
  logic rate_ok;

  elw_cts_pick #(
      .CANDIDATES(CANDIDATES)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (request_i),
      .open_i  (open_i),
      .beats_i (beats_i),
      .found_o (found),
      .ahead_o (ahead),
      .winner_o(winner)
  );

  // Add the request to every occurrence's words in the chosen frame, then
  // keep the winner's, so that the adders wait only for the frame pick
  always_comb begin
    lane_o = frame_i[LANE_W-1:0] + LANE_W'(ahead) + 1'b1;
    for (int i = 0; i < CANDIDATES; i++) begin
      filled[i] = row_i[i/REGIONS][i%REGIONS][lane_o*LEN_W+:LEN_W] + len_t'(words_i);
    end
  end

  // Locate the chosen occurrence and its booked words
  always_comb begin
    logic [ROW_W-1:0] row;

    channel_o = (NUM_CHANNELS > 1) ? winner[CANDIDATE_W-1] : 1'b0;
    region_o = winner[REGION_W-1:0];
    frame_o = frame_i + rframe_t'(ahead) + 1'b1;
    offset_o = offset_i[winner];
    row = row_i[0][region_o];
    raced = sealed_i[0];
    for (int c = 1; c < NUM_CHANNELS; c++) begin
      if (channel_o == 1'(c)) begin
        row   = row_i[c][region_o];
        raced = sealed_i[c];
      end
    end
    booked_o = row[lane_o*LEN_W+:LEN_W];
    filled_o = filled[winner];
  end

  // Check the credit, then decide in the order of the reasons
  assign rate_ok = headroom_i >= need_i;

  always_comb begin
    admit_o = 1'b0;
    retry_o = 1'b0;
    if (reason_i != REASON_ADMITTED) begin
      reason_o = reason_i;
    end else if (!rate_ok) begin
      reason_o = REASON_RATE_EXCEEDED;
    end else if (stale_i) begin
      reason_o = REASON_BLOCKING_CHANGED;
    end else if (found) begin
      reason_o = REASON_ADMITTED;
      admit_o  = request_i && !raced;
      retry_o  = request_i && raced;
    end else if (shut_any_i) begin
      reason_o = REASON_BLOCKED;
    end else if (timely_any_i) begin
      reason_o = REASON_NO_ROOM;
    end else begin
      reason_o = REASON_DEADLINE_PAST;
    end
  end

  // Write the booked row, or the swept rows with their cleared lanes
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      write_o[c] = '0;
      for (int r = 0; r < REGIONS; r++) begin
        wdata_o[c][r] = row_i[c][r];
        if (sweep_i && (sweep_channel_i == 1'(c))) begin
          write_o[c][r] = sweep_regions_i[r];
          for (int l = 0; l < LANES; l++) begin
            if (sweep_clear_i[l]) begin
              wdata_o[c][r][l*LEN_W+:LEN_W] = '0;
            end
          end
        end
        if (admit_o && (winner == CANDIDATE_W'(c * REGIONS + r))) begin
          write_o[c][r] = 1'b1;
          wdata_o[c][r][lane_o*LEN_W+:LEN_W] = filled[c*REGIONS+r];
        end
      end
    end
  end

  `ELW_ASSERT(one_operation, clk_i, rst_ni, !(request_i && sweep_i))
  `ELW_ASSERT(admitted_in_room, clk_i, rst_ni,
              admit_o |-> (32'(booked_o) + 32'(words_i) <= 32'(2 ** LEN_W - 1)))

endmodule
