// Earlier owners of the fronthaul slots

module elw_cts_owners
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned SLOT_W       = $clog2(FH_QUEUES),
    localparam int unsigned OFFSET_W     = $clog2(BOOKING_HORIZON) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lanes of each channel, whose base ages the commits out
    input logic   [NUM_CHANNELS-1:0] base_known_i,
    input frame_t                    base_frame_i[NUM_CHANNELS],

    // Slots that a commit gives to a new queue, with the queue that held each
    input logic                install_start_i,
    input frame_t              boundary_i     [NUM_CHANNELS],
    input logic                change_valid_i,
    input logic   [SLOT_W-1:0] change_slot_i,
    input queue_t              change_queue_i,

    // Queue of each slot now
    input queue_t slot_queue_i[FH_QUEUES],

    // Owner of a dropped booking, from its frame less the base of its channel
    input  logic                       miss_valid_i,
    input  logic                       miss_channel_i,
    input  logic        [  SLOT_W-1:0] miss_slot_i,
    input  logic signed [OFFSET_W-1:0] miss_offset_i,
    output queue_t                     miss_queue_o,

    // Owner of the words of a sealed frame, from the frame less the base of its channel
    input  logic                       sealed_channel_i,
    input  logic        [  SLOT_W-1:0] sealed_slot_i,
    input  logic signed [OFFSET_W-1:0] sealed_offset_i,
    output queue_t                     sealed_queue_o,

    // Owner of a lost booking
    input  logic   [SLOT_W-1:0] lost_slot_i [NUM_CHANNELS],
    input  frame_t              lost_frame_i[NUM_CHANNELS],
    output queue_t              lost_queue_o[NUM_CHANNELS]
);

  `include "elw_assert.svh"

  // Keep the commits that gave a slot to a new queue, newest first. Five
  // cover every frame schedule, as the Cooperative path section of the
  // design guide shows.
  localparam int unsigned COMMITS = 5;
  localparam int unsigned SLOTS = FH_QUEUES;

  logic [COMMITS-1:0] valid_q;
  logic [NUM_CHANNELS-1:0] known_q[COMMITS];
  rframe_t boundary_q[COMMITS][NUM_CHANNELS];
  logic [SLOTS-1:0] changed_q[COMMITS];
  queue_t previous_q[COMMITS][SLOTS];
  logic fresh_q;
  logic signed [OFFSET_W:0] ahead_q[COMMITS][NUM_CHANNELS];

  logic [COMMITS-1:0] aged;
  logic same;
  logic open;
  logic record;

  // ---------------------------------------------------------------------------
  // Commits
  // ---------------------------------------------------------------------------

  // Age out a commit once its boundary lies MAX_LEAD frames behind the base
  // on every channel. The sealed frames reach MAX_LEAD - 1 frames behind it.
  always_comb begin
    for (int n = 0; n < COMMITS; n++) begin
      aged[n] = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        rframe_t past;

        past = base_frame_i[c][RFRAME_W-1:0] - boundary_q[n][c];
        if (known_q[n][c] && base_known_i[c] &&
            (past[RFRAME_W-1] || (past < rframe_t'(MAX_LEAD)))) begin
          aged[n] = 1'b0;
        end
      end
    end
  end

  // Add the slots of a commit with the newest entry's boundaries to that
  // entry, where the first earlier queue of a slot stays
  always_comb begin
    same = valid_q[0];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ((known_q[0][c] != base_known_i[c]) ||
          (boundary_q[0][c] != boundary_i[c][RFRAME_W-1:0])) begin
        same = 1'b0;
      end
    end
    open   = change_valid_i && fresh_q && !same;
    record = change_valid_i && (open || !changed_q[0][change_slot_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      fresh_q <= 1'b0;
      for (int n = 0; n < COMMITS; n++) begin
        known_q[n]   <= '0;
        changed_q[n] <= '0;
      end
    end else begin
      valid_q <= valid_q & ~aged;

      if (install_start_i) begin
        fresh_q <= 1'b1;
      end else if (change_valid_i) begin
        fresh_q <= 1'b0;
      end

      // Open an entry for the first slot of a commit
      if (open) begin
        for (int n = COMMITS - 1; n > 0; n--) begin
          valid_q[n]   <= valid_q[n-1] && !aged[n-1];
          known_q[n]   <= known_q[n-1];
          changed_q[n] <= changed_q[n-1];
        end
        valid_q[0]   <= 1'b1;
        known_q[0]   <= base_known_i;
        changed_q[0] <= SLOTS'(1) << change_slot_i;
      end else if (change_valid_i) begin
        changed_q[0][change_slot_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open) begin
      for (int n = COMMITS - 1; n > 0; n--) begin
        boundary_q[n] <= boundary_q[n-1];
        previous_q[n] <= previous_q[n-1];
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        boundary_q[0][c] <= boundary_i[c][RFRAME_W-1:0];
      end
    end
    if (record) begin
      previous_q[0][change_slot_i] <= change_queue_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Owners
  // ---------------------------------------------------------------------------

  // Limit the distance of a boundary from the base to the range of a miss offset
  function automatic logic signed [OFFSET_W:0] distance_of(rframe_t boundary, rframe_t base);
    rframe_t ahead;

    ahead = boundary - base;
    if (!ahead[RFRAME_W-1] && (ahead[RFRAME_W-1:OFFSET_W-1] != '0)) begin
      return (OFFSET_W + 1)'(2 ** (OFFSET_W - 1));
    end else if (ahead[RFRAME_W-1] && (ahead[RFRAME_W-1:OFFSET_W-1] != '1)) begin
      return -(OFFSET_W + 1)'(2 ** (OFFSET_W - 1));
    end
    return ahead[OFFSET_W:0];
  endfunction

  // Register the distances. A sweep reads its first row several cycles after
  // the base or a boundary moves, so the miss walk never sees a stale one.
  always_ff @(posedge clk_i) begin
    for (int n = 0; n < COMMITS; n++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        ahead_q[n][c] <= distance_of(boundary_q[n][c], base_frame_i[c][RFRAME_W-1:0]);
      end
    end
  end

  // Take the queue that held the slot before the oldest kept commit that
  // changed the slot and whose boundary lies after the booking's frame
  function automatic queue_t owner_of(logic channel, logic [SLOT_W-1:0] slot,
                                      logic signed [OFFSET_W-1:0] frame_offset);
    logic signed [OFFSET_W:0] ahead;
    logic signed [OFFSET_W:0] offset;
    logic known;
    queue_t owner;

    offset = $signed({frame_offset[OFFSET_W-1], frame_offset});
    owner  = slot_queue_i[slot];
    for (int n = 0; n < COMMITS; n++) begin
      ahead = ahead_q[n][0];
      known = known_q[n][0];
      for (int c = 1; c < NUM_CHANNELS; c++) begin
        if (channel == 1'(c)) begin
          ahead = ahead_q[n][c];
          known = known_q[n][c];
        end
      end
      if (valid_q[n] && known && changed_q[n][slot] && (ahead > offset)) begin
        owner = previous_q[n][slot];
      end
    end
    return owner;
  endfunction

  assign miss_queue_o   = owner_of(miss_channel_i, miss_slot_i, miss_offset_i);
  assign sealed_queue_o = owner_of(sealed_channel_i, sealed_slot_i, sealed_offset_i);

  // Compare a lost booking with the newest entry only. A map is lost at the
  // latest at the tick after its build, so at most one commit lies between
  // its build and its lost bookings, as the entry maps of the region unit
  // assume.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rframe_t distance;

      distance = lost_frame_i[c][RFRAME_W-1:0] - boundary_q[0][c];
      lost_queue_o[c] = slot_queue_i[lost_slot_i[c]];
      if (valid_q[0] && known_q[0][c] && changed_q[0][lost_slot_i[c]] && distance[RFRAME_W-1]) begin
        lost_queue_o[c] = previous_q[0][lost_slot_i[c]];
      end
    end
  end

  `ELW_ASSERT_F(no_needed_commit_dropped, clk_i, rst_ni,
                !(open && valid_q[COMMITS-1] && !aged[COMMITS-1] && (changed_q[COMMITS-1] != '0)))
  `ELW_ASSERT_F(change_after_start, clk_i, rst_ni, !(install_start_i && change_valid_i))

  for (genvar n = 0; n < COMMITS; n++) begin : g_check
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      `ELW_ASSERT_F(distance_settled, clk_i, rst_ni,
                    !(miss_valid_i && valid_q[n] && (miss_channel_i == 1'(c))) ||
                    (ahead_q[n][c] == distance_of(
                    boundary_q[n][c], base_frame_i[c][RFRAME_W-1:0])))
    end
  end

endmodule
