// Booking row compare stage

module elw_cts_compare
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned SLOT_W       = $clog2(FH_QUEUES),
    localparam int unsigned REGION_W     = $clog2(FH_REGIONS_PER_QUEUE),
    localparam int unsigned LANE_W       = $clog2(BOOKING_HORIZON),
    localparam int unsigned WORDS_W      = LEN_W + 1,
    localparam int unsigned LIMIT_W      = 19,
    localparam int unsigned SUM_W        = LEN_W + 2,
    localparam int unsigned ROW_W        = BOOKING_HORIZON * LEN_W,
    localparam int unsigned CANDIDATES   = NUM_CHANNELS * FH_REGIONS_PER_QUEUE,
    localparam int unsigned DEAD_W       = FH_REGIONS_PER_QUEUE * BOOKING_HORIZON,
    localparam int unsigned HEADROOM_W   = WORDS_W + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation issued with its row read
    input logic                                           issue_i,
    input logic                                           issue_channel_i,
    input logic   [              SLOT_W-1:0]              issue_slot_i,
    input logic   [            REGION_W-1:0]              issue_region_i,
    input logic   [              LANE_W-1:0]              issue_lane_i,
    input logic   [             WORDS_W-1:0]              issue_words_i,
    input frame_t                                         rx_frame_i,
    input frame_t                                         deadline_ahead_i,
    input logic   [                     3:0][LIMIT_W-1:0] deadline_limit_i,
    input logic   [        NUM_CHANNELS-1:0]              seal_known_i,
    input frame_t                                         seal_ahead_i        [NUM_CHANNELS],
    input logic   [        NUM_CHANNELS-1:0]              base_known_i,
    input frame_t                                         last_ahead_i        [NUM_CHANNELS],
    input logic   [        NUM_CHANNELS-1:0]              seal_valid_i,
    input logic   [FH_REGIONS_PER_QUEUE-1:0]              region_mask_i,
    input logic                                           commit_limit_valid_i,
    input frame_t                                         commit_limit_ahead_i,

    // Row RAM read data and the region tables of the slot read
    input logic [ROW_W-1:0] row_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],
    input region_desc_t desc_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],
    input logic [FH_REGIONS_PER_QUEUE-1:0] region_valid_i[NUM_CHANNELS][FH_QUEUES],

    // Occurrences of the slot read that sit under a slice, bit k for frame rx_frame_i + k + 1
    input logic [BOOKING_HORIZON-1:0] blocked_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // Credit of the slot in compare
    output logic [ SLOT_W-1:0] compare_slot_o,
    input  logic [BURST_W-1:0] rate_mirror_i,
    input  logic [WORDS_W-1:0] rate_outstanding_i,
    input  logic               pending_admit_i,
    input  logic [ SLOT_W-1:0] pending_slot_i,
    input  logic [WORDS_W-1:0] pending_words_i,

    // Sweep parameters
    input logic                       sweep_sum_i,
    input logic [         LANE_W-1:0] sweep_sum_lane_i,
    input logic [BOOKING_HORIZON-1:0] sweep_dead_i,

    // Write made in the decide cycle
    input logic                       compare_valid_i,
    input logic                       sweep_write_i,
    input logic [BOOKING_HORIZON-1:0] sweep_clear_i,
    input logic                       admit_i,
    input logic                       admit_channel_i,
    input logic [       REGION_W-1:0] admit_region_i,
    input logic [         LANE_W-1:0] admit_lane_i,
    input len_t                       admit_filled_i,

    // Decide stage
    output logic decide_channel_o,
    output logic [SLOT_W-1:0] decide_slot_o,
    output rframe_t decide_frame_o,
    output logic [NUM_CHANNELS-1:0] decide_seal_seen_o,
    output logic [BOOKING_HORIZON-1:0] decide_open_o[CANDIDATES],
    output word_t decide_offset_o[CANDIDATES],
    output logic decide_shut_any_o,
    output logic decide_timely_any_o,
    output logic [CANDIDATES-1:0] decide_beats_o[CANDIDATES],
    output logic signed [HEADROOM_W-1:0] decide_headroom_o,
    output logic signed [HEADROOM_W-1:0] decide_need_o,
    output logic [FH_REGIONS_PER_QUEUE-1:0] decide_region_mask_o,
    output logic [DEAD_W-1:0] decide_dead_o,
    output logic [SUM_W-1:0] decide_sum_o,
    output logic [FH_REGIONS_PER_QUEUE-1:0] decide_booked_o,
    output len_t decide_lookup_words_o,
    output logic [ROW_W-1:0] decide_row_o[NUM_CHANNELS][FH_REGIONS_PER_QUEUE]
);

  `include "elw_assert.svh"

  localparam int unsigned REGIONS = FH_REGIONS_PER_QUEUE;
  localparam int unsigned LANES = BOOKING_HORIZON;

  // Record of the row write made in the previous cycle, for the one read
  // that could not see it
  typedef struct packed {
    logic                valid;
    logic                channel;
    logic [SLOT_W-1:0]   slot;
    logic [REGIONS-1:0]  zero_regions;
    logic [LANES-1:0]    zero_lanes;
    logic                set;
    logic [REGION_W-1:0] set_region;
    logic [LANE_W-1:0]   set_lane;
    len_t                set_value;
  } write_log_t;

  // Compare stage, the cycle after the read
  logic compare_channel_q;
  logic [SLOT_W-1:0] compare_slot_q;
  logic [REGION_W-1:0] compare_region_q;
  logic [LANE_W-1:0] compare_lane_q;
  logic [WORDS_W-1:0] compare_words_q;
  frame_t compare_frame_q;
  frame_t compare_deadline_ahead_q;
  logic [NUM_CHANNELS-1:0] compare_seal_known_q;
  frame_t compare_seal_ahead_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] compare_base_known_q;
  frame_t compare_last_ahead_q[NUM_CHANNELS];
  logic [LANES-1:0] eligible[NUM_CHANNELS];
  logic [LANES-1:0] limit_none;
  logic [LANES-1:0] limit_open;
  logic [1:0] limit_index[LANES];
  logic [3:0][LIMIT_W-1:0] compare_deadline_limit_q;
  logic [NUM_CHANNELS-1:0] compare_seal_seen_q;
  logic [REGIONS-1:0] compare_region_mask_q;
  logic compare_commit_limit_valid_q;
  frame_t compare_commit_limit_ahead_q;
  logic [ROW_W-1:0] compare_rows[NUM_CHANNELS][REGIONS];
  logic [LANES-1:0] open[NUM_CHANNELS][REGIONS];
  logic [LANES-1:0] shut[NUM_CHANNELS][REGIONS];
  logic [LANES-1:0] timely[NUM_CHANNELS][REGIONS];
  logic shut_any;
  logic timely_any;
  logic [DEAD_W-1:0] compare_dead;
  len_t compare_sum_part[REGIONS];
  len_t decide_sum_part_q[REGIONS];
  logic [CANDIDATES-1:0] beats[CANDIDATES];
  logic signed [HEADROOM_W-1:0] headroom;
  logic signed [HEADROOM_W-1:0] need;
  len_t compare_lookup_words;

  // Writes seen by the reads
  write_log_t log_q;
  write_log_t log_d;
  write_log_t decide_log_q;

  // Apply the previous cycle's write to a row read in that cycle
  function automatic logic [ROW_W-1:0] corrected(
      input logic [ROW_W-1:0] row, input write_log_t log, input logic channel,
      input logic [REGION_W-1:0] region, input logic [SLOT_W-1:0] slot);
    logic [ROW_W-1:0] result;

    result = row;
    if (log.valid && (log.channel == channel) && (log.slot == slot)) begin
      for (int l = 0; l < LANES; l++) begin
        if (log.zero_regions[region] && log.zero_lanes[l]) begin
          result[l*LEN_W+:LEN_W] = '0;
        end
      end
      if (log.set && (log.set_region == region)) begin
        result[log.set_lane*LEN_W+:LEN_W] = log.set_value;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Compare every occurrence, or the lanes of a swept row
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      compare_channel_q <= issue_channel_i;
      compare_slot_q <= issue_slot_i;
      compare_region_q <= issue_region_i;
      compare_lane_q <= issue_lane_i;
      compare_words_q <= issue_words_i;
      compare_frame_q <= rx_frame_i;
      compare_deadline_ahead_q <= deadline_ahead_i;
      compare_seal_known_q <= seal_known_i;
      compare_seal_ahead_q <= seal_ahead_i;
      compare_base_known_q <= base_known_i;
      compare_last_ahead_q <= last_ahead_i;
      compare_deadline_limit_q <= deadline_limit_i;
      compare_seal_seen_q <= seal_valid_i;
      compare_region_mask_q <= region_mask_i;
      compare_commit_limit_valid_q <= commit_limit_valid_i;
      compare_commit_limit_ahead_q <= commit_limit_ahead_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < REGIONS; r++) begin
        compare_rows[c][r] = corrected(row_i[c][r], log_q, 1'(c), REGION_W'(r), compare_slot_q);
      end
    end
  end

  assign compare_slot_o = compare_slot_q;

  // Turn the frame distances taken at issue into limits and eligible lanes.
  // The subtractions sit in the issue cycle, so this stage only clamps and
  // compares.
  elw_cts_limits #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_limits (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .deadline_ahead_i    (compare_deadline_ahead_q),
      .seal_known_i        (compare_seal_known_q),
      .seal_ahead_i        (compare_seal_ahead_q),
      .base_known_i        (compare_base_known_q),
      .last_ahead_i        (compare_last_ahead_q),
      .commit_limit_valid_i(compare_commit_limit_valid_q),
      .commit_limit_ahead_i(compare_commit_limit_ahead_q),
      .limit_none_o        (limit_none),
      .limit_open_o        (limit_open),
      .limit_index_o       (limit_index),
      .eligible_o          (eligible)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_compare
    elw_cts_occurrence u_occurrence (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .row_i           (compare_rows[c]),
        .desc_i          (desc_i[c]),
        .region_valid_i  (region_valid_i[c][compare_slot_q]),
        .frame_i         (compare_frame_q),
        .eligible_i      (eligible[c]),
        .limit_none_i    (limit_none),
        .limit_open_i    (limit_open),
        .deadline_limit_i(compare_deadline_limit_q),
        .limit_index_i   (limit_index),
        .blocked_i       (blocked_i[c]),
        .words_i         (compare_words_q),
        .open_o          (open[c]),
        .shut_o          (shut[c]),
        .timely_o        (timely[c])
    );
  end

  // Reduce the reasons for a request that finds no open occurrence
  always_comb begin
    shut_any   = 1'b0;
    timely_any = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < REGIONS; r++) begin
        shut_any   = shut_any || (shut[c][r] != '0);
        timely_any = timely_any || (timely[c][r] != '0);
      end
    end
  end

  // Find the booked lanes a sweep drops and the words of the sealed frame
  always_comb begin
    logic [ROW_W-1:0] row;

    row = '0;
    compare_dead = '0;
    for (int r = 0; r < REGIONS; r++) begin
      compare_sum_part[r] = '0;
    end
    compare_lookup_words = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (compare_channel_q == 1'(c)) begin
        for (int r = 0; r < REGIONS; r++) begin
          row = compare_rows[c][r];
          for (int l = 0; l < LANES; l++) begin
            compare_dead[r*LANES+l] = compare_region_mask_q[r] && sweep_dead_i[l] &&
                (row[l*LEN_W+:LEN_W] != '0);
          end
          if (sweep_sum_i && compare_region_mask_q[r]) begin
            compare_sum_part[r] = row[sweep_sum_lane_i*LEN_W+:LEN_W];
          end
          if (compare_region_q == REGION_W'(r)) begin
            compare_lookup_words = row[compare_lane_q*LEN_W+:LEN_W];
          end
        end
      end
    end
  end

  // Order the occurrences of one frame by offset, the lower channel first on a tie
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        beats[i][j] = (j != i) && ((desc_i[j/REGIONS][j%REGIONS].offset >
                                     desc_i[i/REGIONS][i%REGIONS].offset) ||
                                    ((desc_i[j/REGIONS][j%REGIONS].offset ==
                                      desc_i[i/REGIONS][i%REGIONS].offset) && (j < i)));
      end
    end
  end

  // Split the credit check so that the decide stage only compares. A request
  // has room when the mirror less the outstanding words covers the words of
  // the admission still on its way to the credit table plus its own.
  assign headroom = $signed(HEADROOM_W'(rate_mirror_i)) - $signed(HEADROOM_W'(rate_outstanding_i));
  assign need = (pending_admit_i && (pending_slot_i == compare_slot_q)) ? $signed(
      HEADROOM_W'(pending_words_i) + HEADROOM_W'(compare_words_q)
  ) : $signed(
      HEADROOM_W'(compare_words_q)
  );

  always_ff @(posedge clk_i) begin
    if (compare_valid_i) begin
      decide_channel_o <= compare_channel_q;
      decide_slot_o <= compare_slot_q;
      decide_frame_o <= compare_frame_q[RFRAME_W-1:0];
      decide_seal_seen_o <= compare_seal_seen_q | seal_valid_i;
      decide_log_q <= log_q;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int r = 0; r < REGIONS; r++) begin
          decide_open_o[c*REGIONS+r]   <= open[c][r];
          decide_offset_o[c*REGIONS+r] <= desc_i[c][r].offset;
        end
      end
      decide_shut_any_o <= shut_any;
      decide_timely_any_o <= timely_any;
      decide_beats_o <= beats;
      decide_headroom_o <= headroom;
      decide_need_o <= need;
      decide_region_mask_o <= compare_region_mask_q;
      decide_dead_o <= compare_dead;
      decide_sum_part_q <= compare_sum_part;
      decide_lookup_words_o <= compare_lookup_words;
    end
  end

  // Add the sealed words of the swept row
  always_comb begin
    decide_sum_o = '0;
    for (int r = 0; r < REGIONS; r++) begin
      decide_sum_o = decide_sum_o + SUM_W'(decide_sum_part_q[r]);
      decide_booked_o[r] = decide_sum_part_q[r] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Rows for the decide stage and the write log
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < REGIONS; r++) begin
        decide_row_o[c][r] =
            corrected(row_i[c][r], decide_log_q, 1'(c), REGION_W'(r), decide_slot_o);
      end
    end
  end

  // Record the write for the read made in this cycle
  always_comb begin
    log_d = '0;
    if (sweep_write_i) begin
      log_d.valid = 1'b1;
      log_d.channel = decide_channel_o;
      log_d.slot = decide_slot_o;
      log_d.zero_regions = decide_region_mask_o;
      log_d.zero_lanes = sweep_clear_i;
    end
    if (admit_i) begin
      log_d.valid = 1'b1;
      log_d.channel = admit_channel_i;
      log_d.slot = decide_slot_o;
      log_d.set = 1'b1;
      log_d.set_region = admit_region_i;
      log_d.set_lane = admit_lane_i;
      log_d.set_value = admit_filled_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else begin
      log_q <= log_d;
    end
  end

  `ELW_ASSERT(write_one_kind, clk_i, rst_ni, !(sweep_write_i && admit_i))

endmodule
