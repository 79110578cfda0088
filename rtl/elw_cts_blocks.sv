// Occurrences blocked by quiet slices

module elw_cts_blocks
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned SLOT_W       = $clog2(FH_QUEUES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  timeline_restart_i,
    input frame_t                rx_frame_i,
    input logic   [MARGIN_W-1:0] drift_margin_i,
    input logic                  commit_active_i,
    input logic                  regions_present_i,

    // Frames whose slices change
    input logic   [NUM_CHANNELS-1:0] plan_valid_i,
    input frame_t                    plan_frame_i[NUM_CHANNELS],

    // ONUs whose occurrences are blocked in every frame by a large EqD move
    input logic [NUM_ONUS-1:0] eqd_hold_i[NUM_CHANNELS],

    // Slices around the frame of the pass
    output frame_t        pass_frame_o,
    input  frame_slices_t slices_i    [NUM_CHANNELS][3],

    // Descriptor reads in cycles that the store leaves free
    input  logic                      desc_free_i,
    output logic                      desc_read_o,
    output logic         [SLOT_W-1:0] desc_slot_o,
    input  region_desc_t              desc_i     [NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // Blocked bits of the slot a request reads, bit k for the receiver
    // frame of its issue cycle plus k + 1
    input  logic                       request_read_i,
    input  logic [         SLOT_W-1:0] request_slot_i,
    output logic [BOOKING_HORIZON-1:0] blocked_o     [NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // A frame that a booking can see waits for its pass
    output logic urgent_o,

    // The margin, an EqD hold or a plan changes the blocked bits of a frame that a booking can see
    output logic changed_o
);

  `include "elw_assert.svh"

  localparam int unsigned SLOTS = FH_QUEUES;
  localparam int unsigned REGIONS = FH_REGIONS_PER_QUEUE;
  localparam int unsigned LANES = BOOKING_HORIZON;
  localparam int unsigned AHEAD = LANES + 1;
  localparam int unsigned AHEAD_W = $clog2(AHEAD);
  localparam int unsigned SPAN_W = 18;
  localparam int unsigned COLUMNS = AHEAD;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);

  localparam logic signed [SPAN_W-1:0] FRAME_SPAN = SPAN_W'(WORDS_PER_FRAME);
  localparam logic signed [SPAN_W-1:0] BELOW_ALL = {1'b1, {(SPAN_W - 1) {1'b0}}};
  localparam logic signed [SPAN_W-1:0] ABOVE_ALL = {1'b0, {(SPAN_W - 1) {1'b1}}};

  // Bounds of the slices around one frame, against which footprints compare.
  // A bound that has no slice behind it is set where no footprint can reach it.
  typedef struct packed {
    logic signed [SPAN_W-1:0] tail_end;
    logic signed [SPAN_W-1:0] open_start;
    logic signed [SPAN_W-1:0] open_end;
    logic signed [SPAN_W-1:0] before_end;
    logic signed [SPAN_W-1:0] after_start;
  } bounds_t;

  // Blocked bits, one RAM per channel with a row per queue slot and a column
  // group per region slot. Frame f keeps column (f - B) mod 17, where B is
  // the receiver frame of the last jump, so the 17 frames from the receiver
  // frame plus 1 on never share a column and no bit moves as the receiver
  // frame moves on.
  logic [REGIONS-1:0][COLUMNS-1:0] row_rdata[NUM_CHANNELS];
  logic [REGIONS-1:0][COLUMNS-1:0] row_q[NUM_CHANNELS];
  logic [REGIONS-1:0][COLUMNS-1:0] row_wdata[NUM_CHANNELS];
  logic row_read;
  logic [SLOT_W-1:0] row_slot;
  logic pass_live_q;
  logic row_write;
  logic [COLUMN_W-1:0] column_q;
  logic [COLUMN_W-1:0] column_d;
  logic [COLUMN_W-1:0] rotate_q;
  logic [COLUMN_W-1:0] pass_column_q;
  logic [COLUMN_W:0] pass_sum;

  // Frames that need a pass, bit k for the receiver frame plus k + 1
  logic [AHEAD-1:0] dirty_q;
  logic [AHEAD-1:0] dirty_d;
  frame_t rx_frame_q;
  logic [MARGIN_W-1:0] margin_q;
  logic [NUM_ONUS-1:0] hold_q[NUM_CHANNELS];
  logic hold_changed;
  logic frame_moved;
  logic frame_stepped;
  logic redo_all;
  logic plan_visible;

  // Pass over every slot for one frame
  logic pass_active_q;
  frame_t pass_frame_q;
  logic [SLOT_W:0] pass_next_q;
  logic bounds_ready_q;
  bounds_t bounds_q[NUM_CHANNELS];
  logic pass_start;
  logic [AHEAD_W-1:0] pass_pick;
  logic pass_found;
  frame_t pass_ahead;
  logic pass_visible;

  // Footprint and compare stages
  logic footprint_valid_q;
  logic [SLOT_W-1:0] footprint_slot_q;
  logic compare_valid_q;
  logic [SLOT_W-1:0] compare_slot_q;
  logic signed [SPAN_W-1:0] start_q[NUM_CHANNELS][REGIONS];
  logic signed [SPAN_W-1:0] end_q[NUM_CHANNELS][REGIONS];
  logic held_q[NUM_CHANNELS][REGIONS];
  logic [REGIONS-1:0] verdict[NUM_CHANNELS];
  logic urgent_q;

  assign frame_moved = rx_frame_i != rx_frame_q;
  assign frame_stepped = rx_frame_i == rx_frame_q + 1'b1;
  always_comb begin
    hold_changed = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      hold_changed = hold_changed || (eqd_hold_i[c] != hold_q[c]);
    end
  end

  assign redo_all = timeline_restart_i || commit_active_i || (drift_margin_i != margin_q) ||
      hold_changed || (frame_moved && !frame_stepped);

  // Flag a change that requests in flight must not see past
  always_comb begin
    frame_t ahead;

    plan_visible = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int n = -1; n <= 1; n++) begin
        ahead = plan_frame_i[c] + frame_t'(n) - rx_frame_i;
        if (plan_valid_i[c] && (ahead >= 32'd1) && (ahead <= 32'(LANES))) begin
          plan_visible = 1'b1;
        end
      end
    end
  end

  assign changed_o = (drift_margin_i != margin_q) || hold_changed || plan_visible;

  // ---------------------------------------------------------------------------
  // Frames to pass over
  // ---------------------------------------------------------------------------

  // Pick the nearest frame first, so that the frames a booking sees are done first
  always_comb begin
    pass_found = 1'b0;
    pass_pick  = '0;
    for (int k = AHEAD - 1; k >= 0; k--) begin
      if (dirty_q[k]) begin
        pass_found = 1'b1;
        pass_pick  = AHEAD_W'(k);
      end
    end
  end

  assign pass_start = !pass_active_q && !footprint_valid_q && !compare_valid_q && pass_found &&
      !frame_moved && !redo_all;

  assign pass_sum = (COLUMN_W + 1)'(column_q) + (COLUMN_W + 1)'(pass_pick) + 1'b1;

  // Follow the column of the receiver frame, starting again at 0 after a jump
  always_comb begin
    column_d = column_q;
    if (frame_moved) begin
      if (!frame_stepped) begin
        column_d = '0;
      end else if (column_q == COLUMN_W'(COLUMNS - 1)) begin
        column_d = '0;
      end else begin
        column_d = column_q + 1'b1;
      end
    end
  end

  always_comb begin
    frame_t ahead;

    ahead   = '0;
    dirty_d = dirty_q;
    if (pass_start) begin
      dirty_d[pass_pick] = 1'b0;
    end

    // Move the marks with the receiver frame, the new last frame marked
    if (frame_moved && frame_stepped) begin
      dirty_d = {1'b1, dirty_q[AHEAD-1:1]};
    end

    // Mark the frames whose footprints can meet the new slices
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (plan_valid_i[c]) begin
        for (int n = -1; n <= 1; n++) begin
          ahead = plan_frame_i[c] + frame_t'(n) - rx_frame_i;
          if ((ahead >= 32'd1) && (ahead <= 32'(AHEAD))) begin
            dirty_d[AHEAD_W'(ahead-1)] = 1'b1;
          end
        end
      end
    end

    if (redo_all) begin
      dirty_d = '1;
    end

    // Keep nothing to do while no region exists, since every region comes with a commit
    if (!regions_present_i && !commit_active_i) begin
      dirty_d = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------

  assign pass_frame_o = pass_frame_q;
  assign pass_ahead = pass_frame_q - rx_frame_i;
  assign pass_visible = (pass_ahead >= 32'd1) && (pass_ahead <= 32'(LANES));

  assign desc_read_o = pass_active_q && bounds_ready_q && !pass_next_q[SLOT_W] && desc_free_i &&
      !commit_active_i;
  assign desc_slot_o = pass_next_q[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_frame_q <= '0;
      column_q <= '0;
      margin_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        hold_q[c] <= '0;
      end
      dirty_q <= '0;
      pass_active_q <= 1'b0;
      pass_frame_q <= '0;
      pass_column_q <= '0;
      pass_next_q <= '0;
      bounds_ready_q <= 1'b0;
      footprint_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      urgent_q <= 1'b0;
    end else begin
      rx_frame_q <= rx_frame_i;
      column_q <= column_d;
      margin_q <= drift_margin_i;
      hold_q <= eqd_hold_i;
      dirty_q <= dirty_d;
      footprint_valid_q <= desc_read_o;
      compare_valid_q <= footprint_valid_q;
      urgent_q <= (dirty_d[LANES-1:0] != '0) || (pass_active_q && pass_visible);

      if (pass_start) begin
        pass_active_q <= 1'b1;
        pass_frame_q <= rx_frame_i + frame_t'(pass_pick) + 1'b1;
        pass_column_q <= (pass_sum >= (COLUMN_W + 1)'(COLUMNS)) ?
            COLUMN_W'(pass_sum - (COLUMN_W + 1)'(COLUMNS)) : COLUMN_W'(pass_sum);
        pass_next_q <= '0;
        bounds_ready_q <= 1'b0;
      end else if (redo_all) begin
        pass_active_q <= 1'b0;
      end else if (pass_active_q) begin
        bounds_ready_q <= 1'b1;
        if (desc_read_o) begin
          pass_next_q <= pass_next_q + 1'b1;
        end else if (pass_next_q[SLOT_W] && !footprint_valid_q && !compare_valid_q) begin
          pass_active_q <= 1'b0;
        end
      end
    end
  end

  assign urgent_o = urgent_q;

  // Turn the slices of the frame and its neighbours into bounds
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (pass_active_q && !bounds_ready_q) begin
        bounds_q[c].tail_end <= (slices_i[c][1].tail_end != '0) ?
            SPAN_W'(slices_i[c][1].tail_end) : BELOW_ALL;
        bounds_q[c].open_start <= SPAN_W'(slices_i[c][1].open.start);
        bounds_q[c].open_end <= slices_i[c][1].open.valid ?
            SPAN_W'(slices_i[c][1].open_end) : BELOW_ALL;

        // A footprint that starts below 0 meets the previous frame up to its last slice end
        if (slices_i[c][0].open.valid) begin
          bounds_q[c].before_end <= SPAN_W'(slices_i[c][0].open_end) - FRAME_SPAN;
        end else if (slices_i[c][0].tail_end != '0) begin
          bounds_q[c].before_end <= SPAN_W'(slices_i[c][0].tail_end) - FRAME_SPAN;
        end else begin
          bounds_q[c].before_end <= BELOW_ALL;
        end

        // A footprint that ends above 48,600 meets the next frame from its first slice start
        if (slices_i[c][2].tail_end != '0) begin
          bounds_q[c].after_start <= FRAME_SPAN;
        end else if (slices_i[c][2].open.valid) begin
          bounds_q[c].after_start <= SPAN_W'(slices_i[c][2].open.start) + FRAME_SPAN;
        end else begin
          bounds_q[c].after_start <= ABOVE_ALL;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Footprints of the regions read, then their verdicts against the bounds
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (footprint_valid_q) begin
      compare_slot_q <= footprint_slot_q;
      row_q <= row_rdata;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int r = 0; r < REGIONS; r++) begin
          start_q[c][r] <= SPAN_W'(desc_i[c][r].offset) - SPAN_W'(desc_i[c][r].head) -
              SPAN_W'(margin_q);
          end_q[c][r] <= SPAN_W'(desc_i[c][r].offset) + SPAN_W'(desc_i[c][r].length) +
              SPAN_W'(margin_q);
          held_q[c][r] <= hold_q[c][desc_i[c][r].onu];
        end
      end
    end
    if (desc_read_o) begin
      footprint_slot_q <= desc_slot_o;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < REGIONS; r++) begin
        verdict[c][r] = held_q[c][r] || (start_q[c][r] < bounds_q[c].tail_end) ||
            ((start_q[c][r] < bounds_q[c].open_end) && (bounds_q[c].open_start < end_q[c][r])) ||
            (start_q[c][r] < bounds_q[c].before_end) || (end_q[c][r] > bounds_q[c].after_start);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Blocked bit RAMs
  // ---------------------------------------------------------------------------

  // Write the pass's column back into the row read with the descriptors. A
  // pass that the receiver frame has left behind writes nothing. The check is
  // a cycle late to keep the frame subtraction off the RAM write enables, and
  // a late write lands in the column of the new last frame, whose pass follows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_live_q <= 1'b0;
    end else begin
      pass_live_q <= (pass_ahead >= 32'd1) && (pass_ahead <= 32'(AHEAD));
    end
  end

  assign row_write = compare_valid_q && pass_live_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < REGIONS; r++) begin
        row_wdata[c][r] = row_q[c][r];
        row_wdata[c][r][pass_column_q] = verdict[c][r];
      end
    end
  end

  // Read with the descriptors, for a request or for a pass
  assign row_read = request_read_i || desc_read_o;
  assign row_slot = desc_read_o ? desc_slot_o : request_slot_i;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    elw_ram_1r1w #(
        .WIDTH(REGIONS * COLUMNS),
        .DEPTH(SLOTS)
    ) u_row (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (row_read),
        .raddr_i(row_slot),
        .rdata_o(row_rdata[c]),
        .write_i(row_write),
        .waddr_i(compare_slot_q),
        .wdata_i(row_wdata[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Read for the compare stage
  // ---------------------------------------------------------------------------

  // Note the column of the receiver frame in every cycle, so that the compare
  // stage turns the row read at issue by the frame seen at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= column_d;
    end
  end

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sixteen frames of the horizon are taken from the turned row
    logic [2*COLUMNS-1:0] doubled;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [COLUMN_W:0] shift;

    shift = (COLUMN_W + 1)'(rotate_q) + 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < REGIONS; r++) begin
        doubled = {row_rdata[c][r], row_rdata[c][r]} >> shift;
        blocked_o[c][r] = doubled[LANES-1:0];
      end
    end
  end

  `ELW_ASSERT(read_when_free, clk_i, rst_ni, desc_read_o |-> desc_free_i)
  `ELW_ASSERT(pass_in_reach, clk_i, rst_ni,
              (pass_active_q && !redo_all) |-> (pass_ahead <= 32'(AHEAD)))
  `ELW_ASSERT(stage_after_read, clk_i, rst_ni, compare_valid_q |-> $past(footprint_valid_q))

endmodule
