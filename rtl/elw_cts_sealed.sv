// Bookings of sealed frames

module elw_cts_sealed
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS   = 1,
    localparam int unsigned SLOT_W         = $clog2(FH_QUEUES),
    localparam int unsigned REGION_W       = $clog2(FH_REGIONS_PER_QUEUE),
    localparam int unsigned ENTRIES        = MAX_LEAD,
    localparam int unsigned SEALED_INDEX_W = $clog2(MAX_LEAD),
    localparam int unsigned ROW_W          = MAX_LEAD * FH_REGIONS_PER_QUEUE
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries set whole at a seal, bit k for the frame whose low bits are k
    input logic [ENTRIES-1:0] fill_i[NUM_CHANNELS],
    input logic [ENTRIES-1:0] drop_i[NUM_CHANNELS],

    // Seal pointers, which give the frames the entries hold
    input logic   [NUM_CHANNELS-1:0] seal_known_i,
    input frame_t                    seal_frame_i[NUM_CHANNELS],

    // Booked regions of the sealed frame in one swept row
    input logic                            sweep_write_i,
    input logic                            sweep_channel_i,
    input logic [              SLOT_W-1:0] sweep_slot_i,
    input logic [      SEALED_INDEX_W-1:0] sweep_entry_i,
    input logic [FH_REGIONS_PER_QUEUE-1:0] sweep_booked_i,

    // Bookings already counted as lost
    input logic   [NUM_CHANNELS-1:0] lost_valid_i,
    input frame_t                    lost_frame_i [NUM_CHANNELS],
    input logic   [      SLOT_W-1:0] lost_slot_i  [NUM_CHANNELS],
    input logic   [    REGION_W-1:0] lost_region_i[NUM_CHANNELS],

    // Row of one slot, bit k * FH_REGIONS_PER_QUEUE + r for entry k and region r
    input  logic              read_channel_i,
    input  logic [SLOT_W-1:0] read_slot_i,
    output logic [ ROW_W-1:0] read_row_o
);

  `include "elw_assert.svh"

  localparam int unsigned SLOTS = FH_QUEUES;
  localparam int unsigned REGIONS = FH_REGIONS_PER_QUEUE;

  logic [ROW_W-1:0] rows_q[NUM_CHANNELS][SLOTS];
  logic [NUM_CHANNELS-1:0] lost_valid_q;
  rframe_t lost_frame_q[NUM_CHANNELS];
  logic [SLOT_W-1:0] lost_slot_q[NUM_CHANNELS];
  logic [REGION_W-1:0] lost_region_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] lost_held;

  // Register a loss before it fans out to every slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_q <= '0;
    end else begin
      lost_valid_q <= lost_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lost_frame_q[c]  <= lost_frame_i[c][RFRAME_W-1:0];
      lost_slot_q[c]   <= lost_slot_i[c];
      lost_region_q[c] <= lost_region_i[c];
    end
  end

  // Clear only a loss of a frame that an entry still holds. A lost map lies
  // a few frames behind the seal pointer, so the low frame bits suffice.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rframe_t behind;

      behind = seal_frame_i[c][RFRAME_W-1:0] - lost_frame_q[c];
      lost_held[c] = lost_valid_q[c] && seal_known_i[c] && (behind < rframe_t'(ENTRIES));
    end
  end

  // Open an entry with every bit set, so that a loss counted before the
  // sweep reaches its row stays cleared when the sweep keeps the booked bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          rows_q[c][s] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          logic [ROW_W-1:0] row;

          row = rows_q[c][s];

          // Fill or drop whole entries
          for (int k = 0; k < ENTRIES; k++) begin
            if (fill_i[c][k]) begin
              row[k*REGIONS+:REGIONS] = '1;
            end else if (drop_i[c][k]) begin
              row[k*REGIONS+:REGIONS] = '0;
            end
          end

          // Keep the booked regions of the swept row
          if (sweep_write_i && (sweep_channel_i == 1'(c)) && (sweep_slot_i == SLOT_W'(s))) begin
            row[sweep_entry_i*REGIONS+:REGIONS] = row[sweep_entry_i*REGIONS+:REGIONS] &
                sweep_booked_i;
          end

          // Clear a lost booking
          if (lost_held[c] && (lost_slot_q[c] == SLOT_W'(s))) begin
            row[{lost_frame_q[c][SEALED_INDEX_W-1:0], lost_region_q[c]}] = 1'b0;
          end

          rows_q[c][s] <= row;
        end
      end
    end
  end

  always_comb begin
    read_row_o = rows_q[0][read_slot_i];
    for (int c = 1; c < NUM_CHANNELS; c++) begin
      if (read_channel_i == 1'(c)) begin
        read_row_o = rows_q[c][read_slot_i];
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    `ELW_ASSERT_F(fill_or_drop, clk_i, rst_ni, (fill_i[c] & drop_i[c]) == '0)
    `ELW_ASSERT_F(fill_one_entry, clk_i, rst_ni, $onehot0(fill_i[c]))
  end

endmodule
