// Miss walk over a swept row

module elw_cts_walk
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned SLOT_W       = $clog2(FH_QUEUES),
    localparam int unsigned LANE_W       = $clog2(BOOKING_HORIZON),
    localparam int unsigned ROW_W        = BOOKING_HORIZON * LEN_W,
    localparam int unsigned DEAD_W       = FH_REGIONS_PER_QUEUE * BOOKING_HORIZON,
    localparam int unsigned SEALED_W     = FH_REGIONS_PER_QUEUE * MAX_LEAD,
    localparam int unsigned OFFSET_W     = LANE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Booked lanes dropped by the sweep of one row, bit r * 16 + l
    input  logic                   load_i,
    input  logic    [  DEAD_W-1:0] dead_i,
    // Booked regions of sealed frames that a restart counts, bit
    // k * FH_REGIONS_PER_QUEUE + r for the frame whose low bits are k
    input  logic    [SEALED_W-1:0] sealed_i,
    input  logic    [  SLOT_W-1:0] slot_i,
    input  logic                   channel_i,
    input  rframe_t                base_i,
    output logic                   busy_o,

    // Row data still held on the RAM outputs
    input logic [ROW_W-1:0] row_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // One miss per booked occurrence, with its frame less the base
    output logic                       miss_valid_o,
    input  logic                       miss_ready_i,
    output logic                       miss_channel_o,
    output logic        [  SLOT_W-1:0] miss_slot_o,
    output logic signed [OFFSET_W-1:0] miss_offset_o,
    output rframe_t                    miss_frame_o,

    // Words of each miss leave the outstanding count
    output logic              release_valid_o,
    output logic [SLOT_W-1:0] release_slot_o,
    output len_t              release_words_o
);

  `include "elw_assert.svh"

  localparam int unsigned REGION_W = $clog2(FH_REGIONS_PER_QUEUE);
  localparam int unsigned SEALED_INDEX_W = $clog2(MAX_LEAD);
  localparam int unsigned BITS_W = DEAD_W + SEALED_W;
  localparam int unsigned INDEX_W = $clog2(BITS_W);

  // Lanes first, then the sealed frames
  logic [BITS_W-1:0] dead_q;
  logic [BITS_W-1:0] dead_d;
  logic dead_any;
  logic sealed;
  logic [REGION_W+SEALED_INDEX_W-1:0] sealed_index;
  logic [SEALED_INDEX_W-1:0] entry;
  logic [SEALED_INDEX_W-1:0] back;
  logic [LANE_W-1:0] ahead;
  logic busy_q;
  logic [SLOT_W-1:0] slot_q;
  logic channel_q;
  rframe_t base_q;
  logic [INDEX_W-1:0] index;
  logic [REGION_W-1:0] region;
  logic [LANE_W-1:0] lane;
  logic [ROW_W-1:0] row;
  logic take;

  assign take = miss_valid_o && miss_ready_i;

  // Take the lowest dead lane first
  elw_cts_first #(
      .WIDTH  (BITS_W),
      .HIGHEST(1'b0)
  ) u_first (
      .bits_i (dead_q),
      .found_o(dead_any),
      .index_o(index)
  );

  always_comb begin
    sealed = index >= INDEX_W'(DEAD_W);
    sealed_index = (REGION_W + SEALED_INDEX_W)'(index - INDEX_W'(DEAD_W));
    entry = sealed_index[REGION_W+:SEALED_INDEX_W];
    region = sealed ? sealed_index[REGION_W-1:0] : index[LANE_W+:REGION_W];
    lane = index[LANE_W-1:0];
    row = row_i[0][region];
    for (int c = 1; c < NUM_CHANNELS; c++) begin
      if (channel_q == 1'(c)) begin
        row = row_i[c][region];
      end
    end
  end

  always_comb begin
    dead_d = dead_q;
    if (load_i) begin
      dead_d = {sealed_i, dead_i};
    end else if (take) begin
      dead_d[index] = 1'b0;
    end
  end

  // Register the busy flag from the next dead lanes. The store stops its
  // reads on it, and an OR of the lanes held would sit in front of the read
  // enables of every booking row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
      busy_q <= 1'b0;
      release_valid_o <= 1'b0;
    end else begin
      dead_q <= dead_d;
      busy_q <= dead_d != '0;
      release_valid_o <= take && !sealed;
    end
  end

  assign busy_o = busy_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      slot_q <= slot_i;
      channel_q <= channel_i;
      base_q <= base_i;
    end
    if (take) begin
      release_slot_o  <= slot_q;
      release_words_o <= row[lane*LEN_W+:LEN_W];
    end
  end

  assign miss_valid_o = busy_o;
  assign miss_channel_o = channel_q;
  assign miss_slot_o = slot_q;

  // Count a sealed frame back from the base. Its words stay sealed for the debit.
  assign back = base_q[SEALED_INDEX_W-1:0] - entry;
  assign ahead = lane - base_q[LANE_W-1:0];
  assign miss_offset_o = sealed ? -$signed(OFFSET_W'(back)) : $signed(OFFSET_W'(ahead));
  assign miss_frame_o = sealed ? base_q - rframe_t'(back) : base_q + rframe_t'(ahead);

  `ELW_ASSERT_F(busy_when_dead, clk_i, rst_ni, busy_q == dead_any)
  `ELW_ASSERT(load_when_idle, clk_i, rst_ni, load_i |-> !busy_o)
  `ELW_ASSERT_STREAM(miss_held, clk_i, rst_ni, miss_valid_o, miss_ready_i, {
                     miss_channel_o, miss_slot_o, miss_frame_o})

endmodule
