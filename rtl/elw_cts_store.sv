// Booking store

module elw_cts_store
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS   = 1,
    localparam int unsigned SLOT_W         = $clog2(FH_QUEUES),
    localparam int unsigned REGION_W       = $clog2(FH_REGIONS_PER_QUEUE),
    localparam int unsigned LANE_W         = $clog2(BOOKING_HORIZON),
    localparam int unsigned WORDS_W        = LEN_W + 1,
    localparam int unsigned LIMIT_W        = 19,
    localparam int unsigned SUM_W          = LEN_W + 2,
    localparam int unsigned SEALED_INDEX_W = $clog2(MAX_LEAD),
    localparam int unsigned SEALED_W       = MAX_LEAD * FH_REGIONS_PER_QUEUE,
    localparam int unsigned OFFSET_W       = LANE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Converted requests
    input  logic                          request_valid_i,
    output logic                          request_ready_o,
    input  logic            [  TAG_W-1:0] request_tag_i,
    input  queue_t                        request_queue_i,
    input  verdict_reason_e               request_reason_i,
    input  logic            [WORDS_W-1:0] request_words_i,
    input  frame_t                        request_frame_i,
    input  logic signed     [LIMIT_W-1:0] request_limit_i [4],
    output logic                          busy_o,

    // Verdicts
    output logic         verdict_valid_o,
    output verdict_rec_t verdict_o,

    // Receiver frame and seal pointers
    input frame_t                    rx_frame_i,
    input logic   [NUM_CHANNELS-1:0] seal_valid_i,
    input logic   [NUM_CHANNELS-1:0] seal_known_i,
    input frame_t                    seal_frame_i[NUM_CHANNELS],
    input logic   [NUM_CHANNELS-1:0] base_known_i,
    input frame_t                    base_frame_i[NUM_CHANNELS],
    input frame_t                    base_last_i [NUM_CHANNELS],
    input logic                      base_moved_i,

    // Commit accepted and the frame limit it sets
    input logic commit_accepted_i,
    input rframe_t commit_frame_i,
    input logic commit_limit_valid_i,
    input frame_t commit_limit_frame_i,

    // Occurrences under a slice, bit k for the receiver frame at issue plus k + 1
    input logic [BOOKING_HORIZON-1:0] blocked_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],
    input logic blocked_stale_i,

    // Match and region tables
    input logic [FH_QUEUES-1:0] slot_valid_i,
    input queue_t slot_queue_i[FH_QUEUES],
    input logic [FH_QUEUES-1:0] slot_known_i,
    input logic [FH_REGIONS_PER_QUEUE-1:0] region_valid_i[NUM_CHANNELS][FH_QUEUES],
    input logic [FH_REGIONS_PER_QUEUE-1:0] retire_mask_i[NUM_CHANNELS][FH_QUEUES],
    output logic desc_read_o,
    output logic [SLOT_W-1:0] desc_slot_o,
    output logic desc_free_o,
    input region_desc_t desc_i[NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // Credit
    output logic [ SLOT_W-1:0] rate_slot_o,
    input  logic [BURST_W-1:0] rate_mirror_i,
    input  logic [WORDS_W-1:0] rate_outstanding_i,
    output logic               admit_valid_o,
    output logic [ SLOT_W-1:0] admit_slot_o,
    output logic [WORDS_W-1:0] admit_words_o,
    output logic               sealed_valid_o,
    output logic [ SLOT_W-1:0] sealed_slot_o,
    output logic [  SUM_W-1:0] sealed_words_o,
    output logic               release_valid_o,
    output logic [ SLOT_W-1:0] release_slot_o,
    output len_t               release_words_o,

    // Placeholder lookups from the map units
    input  logic         [NUM_CHANNELS-1:0] booking_request_i,
    input  booking_ref_t                    booking_ref_i     [NUM_CHANNELS],
    output logic         [NUM_CHANNELS-1:0] booking_response_o,
    output len_t                            booking_words_o   [NUM_CHANNELS],
    output entry_index_t                    lookup_entry_o    [NUM_CHANNELS],
    output frame_t                          lookup_frame_o    [NUM_CHANNELS],
    input  logic         [NUM_CHANNELS-1:0] lookup_valid_i,
    input  logic         [      SLOT_W-1:0] lookup_slot_i     [NUM_CHANNELS],
    input  logic         [    REGION_W-1:0] lookup_region_i   [NUM_CHANNELS],

    // Sweeps over every slot of one channel
    input  logic                          exclusive_i,
    input  logic                          sweep_start_i,
    input  logic                          sweep_retire_i,
    input  logic                          sweep_channel_i,
    input  logic    [BOOKING_HORIZON-1:0] sweep_dead_i,
    input  logic    [BOOKING_HORIZON-1:0] sweep_clear_i,
    input  logic                          sweep_sum_i,
    input  logic    [         LANE_W-1:0] sweep_sum_lane_i,
    input  logic    [       MAX_LEAD-1:0] sweep_sealed_i,
    input  rframe_t                       sweep_base_i,
    output logic                          sweep_done_o,

    // Booked regions of sealed frames, written and read by the sweeps
    output logic                            booked_write_o,
    output logic                            booked_channel_o,
    output logic [              SLOT_W-1:0] booked_slot_o,
    output logic [      SEALED_INDEX_W-1:0] booked_entry_o,
    output logic [FH_REGIONS_PER_QUEUE-1:0] booked_regions_o,
    input  logic [            SEALED_W-1:0] booked_row_i,

    // Bookings dropped by a sweep, with the frame less the base
    output logic miss_valid_o,
    input logic miss_ready_i,
    output logic miss_channel_o,
    output logic [SLOT_W-1:0] miss_slot_o,
    output logic signed [OFFSET_W-1:0] miss_offset_o,
    output rframe_t miss_frame_o
);

  `include "elw_assert.svh"

  localparam int unsigned SLOTS = FH_QUEUES;
  localparam int unsigned REGIONS = FH_REGIONS_PER_QUEUE;
  localparam int unsigned LANES = BOOKING_HORIZON;
  localparam int unsigned ROW_W = LANES * LEN_W;
  localparam int unsigned CANDIDATES = NUM_CHANNELS * REGIONS;
  localparam int unsigned DEAD_W = REGIONS * LANES;
  localparam int unsigned HEADROOM_W = WORDS_W + 3;
  localparam int unsigned CHOICES = CANDIDATES + 1;

  // Requests take two of every three reads while lookups or sweeps wait. At
  // one in two, sixteen requests in flight behind a seal sweep came within a
  // few cycles of the verdict deadline.
  localparam logic [1:0] REQUEST_RUN = 2'd2;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    queue_t                  queue;
    verdict_reason_e         reason;
    logic [WORDS_W-1:0]      words;
    frame_t                  frame;
    logic [3:0][LIMIT_W-1:0] limit;
    logic [SLOT_W-1:0]       slot;
  } request_t;

  // Row RAM ports, each read by its own copy of the read choice
  logic [REGIONS-1:0] ram_read[NUM_CHANNELS];
  logic [SLOT_W-1:0] ram_read_slot[NUM_CHANNELS][REGIONS];

  // Copies of the read choice
  logic [CHOICES-1:0] choice_issue;
  op_kind_e choice_kind[CHOICES];
  logic [CHOICES-1:0] choice_channel;
  logic [SLOT_W-1:0] choice_slot[CHOICES];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the pipeline's copy gives the retry flag and the lookup channel
  logic [CHOICES-1:0] choice_from_retry;
  logic [CHOICES-1:0] choice_lookup_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_W-1:0] row_raw[NUM_CHANNELS][REGIONS];
  logic [REGIONS-1:0] ram_write[NUM_CHANNELS];
  logic [ROW_W-1:0] ram_wdata[NUM_CHANNELS][REGIONS];
  logic [SLOT_W-1:0] ram_write_slot;

  // Waiting requests
  logic waiting_valid_q;
  request_t waiting_q;
  logic retry_valid_q;
  request_t retry_q;
  request_t incoming;
  logic [SLOTS-1:0] incoming_hit;

  // Issue
  logic issued_q;
  logic [1:0] request_run_q;
  logic issue;
  op_kind_e issue_kind;
  logic issue_from_retry;
  request_t issue_request;
  logic issue_channel;
  logic [SLOT_W-1:0] issue_slot;
  logic [REGION_W-1:0] issue_region;
  logic [LANE_W-1:0] issue_lane;
  logic [NUM_CHANNELS-1:0] lookup_ready;
  logic [NUM_CHANNELS-1:0] lookup_direct;
  logic lookup_channel;
  logic sweep_ready;
  logic run_full;

  // Frame distances at issue
  frame_t deadline_ahead;
  frame_t seal_ahead[NUM_CHANNELS];
  frame_t last_ahead[NUM_CHANNELS];
  frame_t commit_limit_ahead;

  // Frame limit in force when each operation issued
  logic compare_limit_seen_q;
  logic decide_limit_seen_q;
  logic commit_raced;

  // Compare stage, the cycle after the read
  logic compare_valid_q;
  op_kind_e compare_kind_q;
  request_t compare_request_q;
  logic [REGIONS-1:0] region_mask;

  // Decide stage, pick and write
  logic decide_valid_q;
  op_kind_e decide_kind_q;
  logic decide_channel_q;
  logic [SLOT_W-1:0] decide_slot_q;
  request_t decide_request_q;
  rframe_t decide_frame_q;
  logic [NUM_CHANNELS-1:0] decide_seal_seen_q;
  logic [LANES-1:0] decide_open_q[CANDIDATES];
  word_t decide_offset_q[CANDIDATES];
  logic decide_shut_any_q;
  logic decide_timely_any_q;
  logic [CANDIDATES-1:0] decide_beats_q[CANDIDATES];
  logic signed [HEADROOM_W-1:0] decide_headroom_q;
  logic signed [HEADROOM_W-1:0] decide_need_q;
  logic [REGIONS-1:0] decide_region_mask_q;
  logic [DEAD_W-1:0] decide_dead_q;
  logic [SUM_W-1:0] decide_sum_q;
  logic [REGIONS-1:0] decide_booked;
  len_t decide_lookup_words_q;
  logic [ROW_W-1:0] decide_rows[NUM_CHANNELS][REGIONS];
  logic chosen_channel;
  logic [REGION_W-1:0] chosen_region;
  logic [LANE_W-1:0] chosen_lane;
  rframe_t chosen_frame;
  len_t chosen_booked;
  len_t chosen_filled;
  word_t chosen_offset;
  logic admit;
  logic retry;
  verdict_reason_e reason;

  // Verdict stage
  logic verdict_valid_q;
  logic [TAG_W-1:0] verdict_tag_q;
  queue_t verdict_queue_q;
  logic verdict_admit_q;
  verdict_reason_e verdict_reason_q;
  logic verdict_channel_q;
  rframe_t verdict_frame_q;
  word_t verdict_offset_q;
  len_t verdict_booked_q;
  logic [SLOT_W-1:0] verdict_slot_q;
  logic [WORDS_W-1:0] verdict_words_q;

  // Lookups
  logic [NUM_CHANNELS-1:0] lookup_pending_q;
  logic [NUM_CHANNELS-1:0] lookup_checked_q;
  logic [NUM_CHANNELS-1:0] in_range;
  logic [NUM_CHANNELS-1:0] lookup_hit_q;
  logic [SLOT_W-1:0] lookup_slot_q[NUM_CHANNELS];
  logic [REGION_W-1:0] lookup_region_q[NUM_CHANNELS];
  booking_ref_t lookup_ref_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] direct_q;

  // Sweep job
  logic sweep_active_q;
  logic [SLOT_W:0] sweep_next_q;
  logic sweep_retire_q;
  logic sweep_channel_q;
  logic [LANES-1:0] sweep_dead_q;
  logic [LANES-1:0] sweep_clear_q;
  logic sweep_sum_q;
  logic [LANE_W-1:0] sweep_sum_lane_q;
  logic [MAX_LEAD-1:0] sweep_sealed_q;
  rframe_t sweep_base_q;
  logic sweep_in_flight;
  logic sweep_decide;

  // Miss walk over the dead lanes of one row
  logic miss_busy;
  logic [SEALED_W-1:0] sealed_dead;

  // ---------------------------------------------------------------------------
  // Booked-word RAMs, one per channel and region slot, 16 lanes per queue slot
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar r = 0; r < REGIONS; r++) begin : g_region
      elw_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(SLOTS)
      ) u_row (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .read_i (ram_read[c][r]),
          .raddr_i(ram_read_slot[c][r]),
          .rdata_o(row_raw[c][r]),
          .write_i(ram_write[c][r]),
          .waddr_i(ram_write_slot),
          .wdata_i(ram_wdata[c][r])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Requests waiting for the store
  // ---------------------------------------------------------------------------

  // Find the queue's slot as the request arrives. A queue holds at most one
  // slot, so the hits are one-hot and an OR of the indices needs no priority chain.
  always_comb begin
    incoming.tag   = request_tag_i;
    incoming.queue = request_queue_i;
    incoming.words = request_words_i;
    incoming.frame = request_frame_i;
    for (int c = 0; c < 4; c++) begin
      incoming.limit[c] = request_limit_i[c];
    end
    incoming.slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      incoming_hit[s] = slot_valid_i[s] && (slot_queue_i[s] == request_queue_i);
      incoming.slot   = incoming.slot | (incoming_hit[s] ? SLOT_W'(s) : '0);
    end
    incoming.reason = request_reason_i;
    if ((request_reason_i != REASON_MALFORMED) && ((incoming_hit & slot_known_i) == '0)) begin
      incoming.reason = REASON_UNKNOWN_QUEUE;
    end
  end

  // Take a request only into an empty waiting register. Reads are two cycles
  // apart anyway, and a ready that waited for the issue decision would run
  // through the conversion stall into the request port in one cycle.
  assign request_ready_o = !waiting_valid_q;

  // ---------------------------------------------------------------------------
  // Issue, one row read every other cycle so each read's data holds until its write
  // ---------------------------------------------------------------------------

  // Check a lookup's region and lane range one cycle ahead of its issue.
  // The check is taken again every cycle, and a lookup waits out the cycle
  // after the lanes move, when the check still shows the old lanes.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic checked;

      lookup_entry_o[c] = lookup_ref_q[c].entry;
      lookup_frame_o[c] = lookup_ref_q[c].frame;
      in_range[c] = base_known_i[c] && ((lookup_ref_q[c].frame - base_frame_i[c]) < 32'(LANES));
      checked = lookup_pending_q[c] && lookup_checked_q[c] && !exclusive_i && !base_moved_i;
      lookup_ready[c] = checked && lookup_hit_q[c];
      lookup_direct[c] = checked && !lookup_hit_q[c];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lookup_hit_q[c] <= lookup_valid_i[c] && in_range[c];
      lookup_slot_q[c] <= lookup_slot_i[c];
      lookup_region_q[c] <= lookup_region_i[c];
    end
  end

  assign sweep_decide = decide_valid_q && (decide_kind_q == OP_SWEEP);
  assign sweep_in_flight = (compare_valid_q && (compare_kind_q == OP_SWEEP)) || sweep_decide;
  assign sweep_ready = sweep_active_q && !sweep_next_q[SLOT_W] && !sweep_in_flight;
  assign run_full = request_run_q == REQUEST_RUN;

  // Make the read choice once for the pipeline, copy 0, and once more for
  // every row RAM
  for (genvar i = 0; i < CHOICES; i++) begin : g_choice
    elw_cts_issue #(
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_issue (
        .issued_i        (issued_q),
        .miss_busy_i     (miss_busy),
        .exclusive_i     (exclusive_i),
        .run_full_i      (run_full),
        .retry_valid_i   (retry_valid_q),
        .retry_slot_i    (retry_q.slot),
        .waiting_valid_i (waiting_valid_q),
        .waiting_slot_i  (waiting_q.slot),
        .lookup_ready_i  (lookup_ready),
        .lookup_slot_i   (lookup_slot_q),
        .sweep_ready_i   (sweep_ready),
        .sweep_channel_i (sweep_channel_q),
        .sweep_slot_i    (sweep_next_q[SLOT_W-1:0]),
        .issue_o         (choice_issue[i]),
        .kind_o          (choice_kind[i]),
        .from_retry_o    (choice_from_retry[i]),
        .channel_o       (choice_channel[i]),
        .lookup_channel_o(choice_lookup_channel[i]),
        .slot_o          (choice_slot[i])
    );
  end

  assign issue = choice_issue[0];
  assign issue_kind = choice_kind[0];
  assign issue_from_retry = choice_from_retry[0];
  assign issue_channel = choice_channel[0];
  assign lookup_channel = choice_lookup_channel[0];
  assign issue_slot = choice_slot[0];

  assign issue_request = retry_valid_q ? retry_q : waiting_q;

  // Find the lookup's region and lane
  always_comb begin
    issue_region = '0;
    issue_lane   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ((issue_kind == OP_LOOKUP) && (lookup_channel == 1'(c))) begin
        issue_region = lookup_region_q[c];
        issue_lane   = lookup_ref_q[c].frame[LANE_W-1:0];
      end
    end
  end

  // Read each row RAM with its own copy
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_read
    for (genvar r = 0; r < REGIONS; r++) begin : g_region
      localparam int unsigned COPY = 1 + c * REGIONS + r;

      assign ram_read[c][r] = choice_issue[COPY] &&
          ((choice_kind[COPY] == OP_REQUEST) || (choice_channel[COPY] == 1'(c)));
      assign ram_read_slot[c][r] = choice_slot[COPY];
    end
  end

  // Address the descriptors by the request's slot whatever is issued. Only a
  // request reads them, and the address then no longer waits for the issue choice.
  assign desc_read_o = issue && (issue_kind == OP_REQUEST);
  assign desc_slot_o = issue_request.slot;

  // Leave the descriptor port to the blocking passes in cycles where no
  // request can issue. The condition uses registers only, so the port choice
  // does not wait for the issue decision either.
  assign desc_free_o = issued_q || exclusive_i || !(waiting_valid_q || retry_valid_q);

  // Measure the frame distances from the receiver frame at issue
  always_comb begin
    deadline_ahead = issue_request.frame - rx_frame_i;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      seal_ahead[c] = seal_frame_i[c] - rx_frame_i;
      last_ahead[c] = base_last_i[c] - rx_frame_i;
    end
    commit_limit_ahead = commit_limit_frame_i - rx_frame_i;
  end

  // ---------------------------------------------------------------------------
  // Compare every occurrence, or the lanes of a swept row
  // ---------------------------------------------------------------------------

  // Only a sweep uses the mask, so index it by the swept slot
  assign region_mask = sweep_retire_q ?
      retire_mask_i[sweep_channel_q][sweep_next_q[SLOT_W-1:0]] : '1;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      compare_kind_q <= issue_kind;
      compare_request_q <= issue_request;
    end
    if (compare_valid_q) begin
      decide_kind_q <= compare_kind_q;
      decide_request_q <= compare_request_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_limit_seen_q <= 1'b0;
      decide_limit_seen_q  <= 1'b0;
    end else begin
      if (issue) begin
        compare_limit_seen_q <= commit_limit_valid_i;
      end
      if (compare_valid_q) begin
        decide_limit_seen_q <= compare_limit_seen_q;
      end
    end
  end

  // Send a request round once more when a commit was accepted after its
  // issue. The accept input counts in its first cycle, before the limit
  // register follows it, so no write of that request reaches a closed frame.
  assign commit_raced = (commit_accepted_i || commit_limit_valid_i) && !decide_limit_seen_q;

  elw_cts_compare #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_compare (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .issue_i              (issue),
      .issue_channel_i      (issue_channel),
      .issue_slot_i         (issue_slot),
      .issue_region_i       (issue_region),
      .issue_lane_i         (issue_lane),
      .issue_words_i        (issue_request.words),
      .rx_frame_i           (rx_frame_i),
      .deadline_ahead_i     (deadline_ahead),
      .seal_known_i         (seal_known_i),
      .seal_ahead_i         (seal_ahead),
      .base_known_i         (base_known_i),
      .last_ahead_i         (last_ahead),
      .deadline_limit_i     (issue_request.limit),
      .seal_valid_i         (seal_valid_i),
      .region_mask_i        (region_mask),
      .commit_limit_valid_i (commit_limit_valid_i),
      .commit_limit_ahead_i (commit_limit_ahead),
      .row_i                (row_raw),
      .desc_i               (desc_i),
      .region_valid_i       (region_valid_i),
      .blocked_i            (blocked_i),
      .compare_slot_o       (rate_slot_o),
      .rate_mirror_i        (rate_mirror_i),
      .rate_outstanding_i   (rate_outstanding_i),
      .pending_admit_i      (verdict_admit_q),
      .pending_slot_i       (verdict_slot_q),
      .pending_words_i      (verdict_words_q),
      .sweep_sum_i          (sweep_sum_q),
      .sweep_sum_lane_i     (sweep_sum_lane_q),
      .sweep_dead_i         (sweep_dead_q),
      .compare_valid_i      (compare_valid_q),
      .sweep_write_i        (sweep_decide),
      .sweep_clear_i        (sweep_clear_q),
      .admit_i              (admit),
      .admit_channel_i      (chosen_channel),
      .admit_region_i       (chosen_region),
      .admit_lane_i         (chosen_lane),
      .admit_filled_i       (chosen_filled),
      .decide_channel_o     (decide_channel_q),
      .decide_slot_o        (decide_slot_q),
      .decide_frame_o       (decide_frame_q),
      .decide_seal_seen_o   (decide_seal_seen_q),
      .decide_open_o        (decide_open_q),
      .decide_offset_o      (decide_offset_q),
      .decide_shut_any_o    (decide_shut_any_q),
      .decide_timely_any_o  (decide_timely_any_q),
      .decide_beats_o       (decide_beats_q),
      .decide_headroom_o    (decide_headroom_q),
      .decide_need_o        (decide_need_q),
      .decide_region_mask_o (decide_region_mask_q),
      .decide_dead_o        (decide_dead_q),
      .decide_sum_o         (decide_sum_q),
      .decide_booked_o      (decide_booked),
      .decide_lookup_words_o(decide_lookup_words_q),
      .decide_row_o         (decide_rows)
  );

  // ---------------------------------------------------------------------------
  // Pick the latest open occurrence and write its row
  // ---------------------------------------------------------------------------

  elw_cts_decide #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .request_i      (decide_valid_q && (decide_kind_q == OP_REQUEST)),
      .reason_i       (decide_request_q.reason),
      .words_i        (decide_request_q.words),
      .frame_i        (decide_frame_q),
      .open_i         (decide_open_q),
      .offset_i       (decide_offset_q),
      .shut_any_i     (decide_shut_any_q),
      .timely_any_i   (decide_timely_any_q),
      .beats_i        (decide_beats_q),
      .headroom_i     (decide_headroom_q),
      .need_i         (decide_need_q),
      .sealed_i       (decide_seal_seen_q | seal_valid_i | {NUM_CHANNELS{commit_raced}}),
      .stale_i        (blocked_stale_i),
      .sweep_i        (sweep_decide),
      .sweep_channel_i(decide_channel_q),
      .sweep_regions_i(decide_region_mask_q),
      .sweep_clear_i  (sweep_clear_q),
      .row_i          (decide_rows),
      .admit_o        (admit),
      .retry_o        (retry),
      .reason_o       (reason),
      .channel_o      (chosen_channel),
      .region_o       (chosen_region),
      .lane_o         (chosen_lane),
      .frame_o        (chosen_frame),
      .offset_o       (chosen_offset),
      .booked_o       (chosen_booked),
      .filled_o       (chosen_filled),
      .write_o        (ram_write),
      .wdata_o        (ram_wdata)
  );

  assign ram_write_slot = decide_slot_q;

  always_ff @(posedge clk_i) begin
    if (decide_valid_q && (decide_kind_q == OP_REQUEST)) begin
      verdict_tag_q <= decide_request_q.tag;
      verdict_queue_q <= decide_request_q.queue;
      verdict_admit_q <= admit;
      verdict_reason_q <= reason;
      verdict_channel_q <= admit ? chosen_channel : 1'b0;
      verdict_frame_q <= admit ? chosen_frame : '0;
      verdict_offset_q <= admit ? chosen_offset : '0;
      verdict_booked_q <= admit ? chosen_booked : '0;
      verdict_slot_q <= decide_request_q.slot;
      verdict_words_q <= decide_request_q.words;
    end else begin
      verdict_admit_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict stage
  // ---------------------------------------------------------------------------

  always_comb begin
    verdict_o.tag = verdict_tag_q;
    verdict_o.queue = verdict_queue_q;
    verdict_o.admit = verdict_admit_q;
    verdict_o.reason = verdict_reason_q;
    verdict_o.channel = verdict_channel_q;
    verdict_o.frame = verdict_frame_q;
    verdict_o.start_word = verdict_offset_q + verdict_booked_q;
  end

  assign verdict_valid_o = verdict_valid_q;
  assign admit_valid_o = verdict_admit_q;
  assign admit_slot_o = verdict_slot_q;
  assign admit_words_o = verdict_words_q;

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_valid_q <= 1'b0;
      retry_valid_q <= 1'b0;
      issued_q <= 1'b0;
      request_run_q <= '0;
      compare_valid_q <= 1'b0;
      decide_valid_q <= 1'b0;
      verdict_valid_q <= 1'b0;
      lookup_pending_q <= '0;
      lookup_checked_q <= '0;
      direct_q <= '0;
      sweep_active_q <= 1'b0;
      sweep_next_q <= '0;
      sweep_retire_q <= 1'b0;
      sweep_channel_q <= 1'b0;
      sweep_dead_q <= '0;
      sweep_clear_q <= '0;
      sweep_sum_q <= 1'b0;
      sweep_sum_lane_q <= '0;
      sweep_sealed_q <= '0;
      sweep_base_q <= '0;
      sealed_valid_o <= 1'b0;
    end else begin
      issued_q <= issue;
      compare_valid_q <= issue;
      decide_valid_q <= compare_valid_q;
      verdict_valid_q <= decide_valid_q && (decide_kind_q == OP_REQUEST) && !retry;
      if (issue && (issue_kind != OP_REQUEST)) begin
        request_run_q <= '0;
      end else if (issue && (request_run_q != REQUEST_RUN)) begin
        request_run_q <= request_run_q + 1'b1;
      end

      // Waiting requests
      if (request_valid_i && request_ready_o) begin
        waiting_valid_q <= 1'b1;
      end else if (issue && (issue_kind == OP_REQUEST) && !issue_from_retry) begin
        waiting_valid_q <= 1'b0;
      end
      if (retry) begin
        retry_valid_q <= 1'b1;
      end else if (issue && issue_from_retry) begin
        retry_valid_q <= 1'b0;
      end

      // Lookups, one outstanding per channel
      direct_q <= lookup_direct;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (booking_request_i[c]) begin
          lookup_pending_q[c] <= 1'b1;
          lookup_checked_q[c] <= 1'b0;
        end else if (lookup_direct[c] ||
                     (issue && (issue_kind == OP_LOOKUP) && (issue_channel == 1'(c)))) begin
          lookup_pending_q[c] <= 1'b0;
          lookup_checked_q[c] <= 1'b0;
        end else if (lookup_pending_q[c]) begin
          lookup_checked_q[c] <= 1'b1;
        end
      end

      // Sweep job
      if (sweep_start_i) begin
        sweep_active_q <= 1'b1;
        sweep_next_q <= '0;
        sweep_retire_q <= sweep_retire_i;
        sweep_channel_q <= sweep_channel_i;
        sweep_dead_q <= sweep_dead_i;
        sweep_clear_q <= sweep_clear_i;
        sweep_sum_q <= sweep_sum_i;
        sweep_sum_lane_q <= sweep_sum_lane_i;
        sweep_sealed_q <= sweep_sealed_i;
        sweep_base_q <= sweep_base_i;
      end else if (sweep_done_o) begin
        sweep_active_q <= 1'b0;
      end else if (issue && (issue_kind == OP_SWEEP)) begin
        sweep_next_q <= sweep_next_q + 1'b1;
      end

      // Sealed words found by the sweep
      sealed_valid_o <= sweep_decide && sweep_sum_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_valid_i && request_ready_o) begin
      waiting_q <= incoming;
    end
    if (retry) begin
      retry_q <= decide_request_q;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (booking_request_i[c]) begin
        lookup_ref_q[c] <= booking_ref_i[c];
      end
    end
    if (sweep_decide) begin
      sealed_slot_o  <= decide_slot_q;
      sealed_words_o <= decide_sum_q;
    end
  end

  assign sweep_done_o = sweep_active_q && sweep_next_q[SLOT_W] && !sweep_in_flight && !miss_busy;

  // Answer lookups
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      booking_response_o[c] = direct_q[c] ||
          (decide_valid_q && (decide_kind_q == OP_LOOKUP) && (decide_channel_q == 1'(c)));
      booking_words_o[c] = direct_q[c] ? '0 : decide_lookup_words_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Booked regions of the sealed frame, kept past the lanes
  // ---------------------------------------------------------------------------

  assign booked_write_o = sweep_decide && sweep_sum_q;
  assign booked_channel_o = decide_channel_q;
  assign booked_slot_o = decide_slot_q;
  assign booked_entry_o = sweep_sum_lane_q[SEALED_INDEX_W-1:0];
  assign booked_regions_o = decide_booked;

  // Take the sealed frames that a restart counts
  always_comb begin
    for (int k = 0; k < MAX_LEAD; k++) begin
      sealed_dead[k*REGIONS+:REGIONS] = booked_row_i[k*REGIONS+:REGIONS] &
          {REGIONS{sweep_sealed_q[k]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Miss walk, reading the row that the sweep left on the RAM outputs. Only an
  // exclusive sweep drops bookings, and it reads no other row meanwhile.
  // ---------------------------------------------------------------------------

  elw_cts_walk #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (sweep_decide && ((decide_dead_q != '0) || (sealed_dead != '0))),
      .dead_i         (decide_dead_q),
      .sealed_i       (sealed_dead),
      .slot_i         (decide_slot_q),
      .channel_i      (decide_channel_q),
      .base_i         (sweep_base_q),
      .busy_o         (miss_busy),
      .row_i          (row_raw),
      .miss_valid_o   (miss_valid_o),
      .miss_ready_i   (miss_ready_i),
      .miss_channel_o (miss_channel_o),
      .miss_slot_o    (miss_slot_o),
      .miss_offset_o  (miss_offset_o),
      .miss_frame_o   (miss_frame_o),
      .release_valid_o(release_valid_o),
      .release_slot_o (release_slot_o),
      .release_words_o(release_words_o)
  );

  assign busy_o = waiting_valid_q || retry_valid_q || verdict_valid_q ||
      (compare_valid_q && (compare_kind_q == OP_REQUEST)) ||
      (decide_valid_q && (decide_kind_q == OP_REQUEST));

  `ELW_ASSERT_F(slot_hits_one_hot, clk_i, rst_ni, !request_valid_i || $onehot0(incoming_hit))

  // Reads stay two cycles apart, and a row is never read while a miss walk uses it
  `ELW_ASSERT_F(reads_apart, clk_i, rst_ni, !(issued_q && compare_valid_q && decide_valid_q))
  `ELW_ASSERT(no_issue_during_walk, clk_i, rst_ni, miss_busy |-> !issue)
  `ELW_ASSERT(request_not_when_free, clk_i, rst_ni, desc_free_o |-> !desc_read_o)
  `ELW_ASSERT(dead_only_exclusive, clk_i, rst_ni,
              (sweep_decide && ((decide_dead_q != '0) || (sealed_dead != '0))) |-> exclusive_i)
  `ELW_ASSERT(one_retry, clk_i, rst_ni, retry |-> (!retry_valid_q || (issue && issue_from_retry)))

  // Check that no booking lands at or after E while the commit waits
  rframe_t commit_distance;

  assign commit_distance = chosen_frame - commit_frame_i;

  `ELW_ASSERT(no_booking_after_commit_frame, clk_i, rst_ni,
              (admit && commit_accepted_i) |-> commit_distance[RFRAME_W-1])
  `ELW_ASSERT(lookup_one_outstanding, clk_i, rst_ni, (booking_request_i & lookup_pending_q) == '0)

endmodule
