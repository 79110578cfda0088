// Cooperative fronthaul path

module elw_cts
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only FRONTHAUL_MARGIN and DRIFT_MARGIN are read here
    input config_t config_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Time and frame schedule
    input snapshot_t snapshot_i,
    input logic      snapshot_update_i,
    input logic      step_pending_i,
    input logic      timeline_restart_i,
    input frame_t    rx_frame_i,
    input logic      commit_accepted_i,
    input frame_t    commit_frame_i,
    input logic      commit_swap_i,

    // Cooperative requests from the distributed unit
    input  logic        s_coop_tvalid_i,
    output logic        s_coop_tready_o,
    input  logic [63:0] s_coop_tdata_i,
    input  logic        s_coop_tlast_i,

    // Verdicts to the distributed unit
    output logic        m_verdict_tvalid_o,
    input  logic        m_verdict_tready_i,
    output logic [63:0] m_verdict_tdata_o,
    output logic        m_verdict_tlast_o,

    // Active fronthaul entries after each commit swap
    input logic      [NUM_CHANNELS-1:0] fh_entry_valid_i,
    input fh_entry_t                    fh_entry_i      [NUM_CHANNELS],

    // Quiet slices of one planned frame per beat
    input logic         [NUM_CHANNELS-1:0] window_plan_valid_i,
    input window_plan_t                    window_plan_i      [NUM_CHANNELS],

    // ONUs held by a large EqD move, and no booking that could meet one
    input  logic [NUM_ONUS-1:0] eqd_hold_i[NUM_CHANNELS],
    output logic                fh_idle_o,

    // Map units
    input  logic         [NUM_CHANNELS-1:0] seal_valid_i,
    input  frame_t                          seal_frame_i        [NUM_CHANNELS],
    input  logic         [NUM_CHANNELS-1:0] booking_request_i,
    input  booking_ref_t                    booking_ref_i       [NUM_CHANNELS],
    output logic         [NUM_CHANNELS-1:0] booking_response_o,
    output len_t                            booking_words_o     [NUM_CHANNELS],
    input  logic         [NUM_CHANNELS-1:0] booking_lost_valid_i,
    output logic         [NUM_CHANNELS-1:0] booking_lost_ready_o,
    input  booking_ref_t                    booking_lost_i      [NUM_CHANNELS],

    // Allocator final sweep
    input  logic                 fh_query_i,
    input  queue_t               fh_query_queue_i,
    output logic       [LEN_W:0] fh_debit_words_o,
    input  logic                 fh_mirror_valid_i,
    input  fh_mirror_t           fh_mirror_i,

    // Deadline misses to the counters
    output logic   miss_valid_o,
    input  logic   miss_ready_i,
    output queue_t miss_queue_o,

    // Host tables and events
    input  table_req_t table_req_i,
    output table_rsp_t table_rsp_o,
    output event_t     event_o
);

  `include "elw_assert.svh"

  // Requests in flight are limited to the verdict buffer, so a verdict
  // never waits for room and the store never stalls on the verdict port.
  localparam int unsigned LEVEL_W = $clog2(VERDICT_BUFFER_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(FH_QUEUES);
  localparam int unsigned REGION_W = $clog2(FH_REGIONS_PER_QUEUE);
  localparam int unsigned LANE_W = $clog2(BOOKING_HORIZON);
  localparam int unsigned WORDS_W = LEN_W + 1;
  localparam int unsigned LIMIT_W = 19;
  localparam int unsigned SUM_W = LEN_W + 2;
  localparam int unsigned SEALED_INDEX_W = $clog2(MAX_LEAD);
  localparam int unsigned SEALED_W = MAX_LEAD * FH_REGIONS_PER_QUEUE;
  localparam int unsigned OFFSET_W = LANE_W + 1;

  // Admission control
  logic [LEVEL_W-1:0] in_flight_q;
  logic ingest_open;
  logic ingest_complete;
  logic verdict_taken;
  logic hold;
  logic exclusive;
  logic drained;
  logic time_blocked;

  // Ingest to conversion
  logic request_valid;
  logic request_ready;
  logic [TAG_W-1:0] request_tag;
  queue_t request_queue;
  logic [REQ_BYTES_W-1:0] request_bytes;
  logic [31:0] request_seconds;
  logic [NS_W-1:0] request_nanoseconds;
  logic request_malformed;

  // Conversion to the store
  logic converted_valid;
  logic converted_ready;
  logic [TAG_W-1:0] converted_tag;
  queue_t converted_queue;
  verdict_reason_e converted_reason;
  logic [WORDS_W-1:0] converted_words;
  frame_t converted_frame;
  logic signed [LIMIT_W-1:0] converted_limit[4];
  logic convert_busy;

  // Verdicts
  logic verdict_valid;
  verdict_rec_t verdict;
  logic verdict_room;
  logic [LEVEL_W-1:0] verdict_level;
  verdict_rec_t verdict_head;
  logic store_busy;

  // Seal pointers
  logic [NUM_CHANNELS-1:0] seal_known;
  frame_t seal_frame[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] base_known;
  frame_t base_frame[NUM_CHANNELS];
  frame_t base_last[NUM_CHANNELS];
  logic base_moved;

  // Quiet slices and blocked bits
  frame_t pass_frame;
  frame_slices_t pass_slices[NUM_CHANNELS][3];
  frame_t plan_frame[NUM_CHANNELS];
  logic blocks_read;
  logic [SLOT_W-1:0] blocks_slot;
  logic desc_free;
  logic blocks_urgent;
  logic blocks_changed;
  logic blocks_stale;
  logic [BOOKING_HORIZON-1:0] blocked[NUM_CHANNELS][FH_REGIONS_PER_QUEUE];

  // Tables
  logic stream_done;
  logic commit_active;
  logic match_start;
  logic match_done;
  logic retire_apply;
  logic install_start;
  logic install_done;
  logic capture_clear;
  logic [FH_QUEUES-1:0] slot_valid;
  queue_t slot_queue[FH_QUEUES];
  logic [FH_QUEUES-1:0] slot_known;
  logic [FH_REGIONS_PER_QUEUE-1:0] region_valid[NUM_CHANNELS][FH_QUEUES];
  logic [FH_REGIONS_PER_QUEUE-1:0] retire_mask[NUM_CHANNELS][FH_QUEUES];
  logic [FH_QUEUES-1:0] outstanding_zero;
  logic slot_reset;
  logic [SLOT_W-1:0] slot_reset_index;
  queue_t slot_reset_queue;
  logic desc_read;
  logic [SLOT_W-1:0] desc_slot;
  region_desc_t desc[NUM_CHANNELS][FH_REGIONS_PER_QUEUE];
  entry_index_t lookup_entry[NUM_CHANNELS];
  frame_t lookup_frame[NUM_CHANNELS];
  frame_t lost_frame[NUM_CHANNELS];
  logic commit_limit_valid;
  frame_t commit_limit_frame;
  logic boundary_known;
  frame_t boundary[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] lookup_valid;
  logic [SLOT_W-1:0] lookup_slot[NUM_CHANNELS];
  logic [REGION_W-1:0] lookup_region[NUM_CHANNELS];
  entry_index_t lost_entry[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] lost_valid;
  logic [SLOT_W-1:0] lost_slot[NUM_CHANNELS];
  logic [REGION_W-1:0] lost_region[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] lost_counted;
  queue_t lost_queue[NUM_CHANNELS];

  // Credit
  logic [SLOT_W-1:0] rate_slot;
  logic [BURST_W-1:0] rate_mirror;
  logic [WORDS_W-1:0] rate_outstanding;
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  logic [WORDS_W-1:0] admit_words;
  logic sealed_valid;
  logic [SLOT_W-1:0] sealed_slot;
  logic [SUM_W-1:0] sealed_words;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  len_t release_words;
  queue_t release_queue_q;
  logic signed [OFFSET_W-1:0] sealed_offset;
  queue_t sealed_queue;
  logic owed_zero;

  // Sweeps
  logic sweep_start;
  logic sweep_retire;
  logic sweep_channel;
  logic [BOOKING_HORIZON-1:0] sweep_dead;
  logic [BOOKING_HORIZON-1:0] sweep_clear;
  logic sweep_sum;
  logic [LANE_W-1:0] sweep_sum_lane;
  logic [MAX_LEAD-1:0] sweep_sealed;
  rframe_t sweep_base;
  logic sweep_done;
  logic sweep_miss_valid;
  logic sweep_miss_ready;
  logic sweep_miss_channel;
  logic [SLOT_W-1:0] sweep_miss_slot;
  logic signed [OFFSET_W-1:0] sweep_miss_offset;
  queue_t sweep_miss_queue;
  rframe_t sweep_miss_frame;

  // Bookings of sealed frames
  logic [MAX_LEAD-1:0] sealed_fill[NUM_CHANNELS];
  logic [MAX_LEAD-1:0] sealed_drop[NUM_CHANNELS];
  logic booked_write;
  logic booked_channel;
  logic [SLOT_W-1:0] booked_slot;
  logic [SEALED_INDEX_W-1:0] booked_entry;
  logic [FH_REGIONS_PER_QUEUE-1:0] booked_regions;
  logic [SEALED_W-1:0] booked_row;

  // ---------------------------------------------------------------------------
  // Admission control
  // ---------------------------------------------------------------------------

  assign verdict_taken = m_verdict_tvalid_o && m_verdict_tready_i;
  assign ingest_open = (in_flight_q < LEVEL_W'(VERDICT_BUFFER_DEPTH)) && !hold;
  assign drained = !request_valid && !convert_busy && !store_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + LEVEL_W'(ingest_complete) - LEVEL_W'(verdict_taken);
    end
  end

  elw_cts_ingest u_ingest (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .open_i               (ingest_open),
      .complete_o           (ingest_complete),
      .s_coop_tvalid_i      (s_coop_tvalid_i),
      .s_coop_tready_o      (s_coop_tready_o),
      .s_coop_tdata_i       (s_coop_tdata_i),
      .s_coop_tlast_i       (s_coop_tlast_i),
      .request_valid_o      (request_valid),
      .request_ready_i      (request_ready),
      .request_tag_o        (request_tag),
      .request_queue_o      (request_queue),
      .request_bytes_o      (request_bytes),
      .request_seconds_o    (request_seconds),
      .request_nanoseconds_o(request_nanoseconds),
      .request_malformed_o  (request_malformed)
  );

  elw_cts_convert u_convert (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .snapshot_i           (snapshot_i),
      .step_pending_i       (step_pending_i),
      .timeline_restart_i   (timeline_restart_i),
      .time_blocked_i       (time_blocked),
      .margin_i             (config_i.fronthaul_margin),
      .request_valid_i      (request_valid),
      .request_ready_o      (request_ready),
      .request_tag_i        (request_tag),
      .request_queue_i      (request_queue),
      .request_bytes_i      (request_bytes),
      .request_seconds_i    (request_seconds),
      .request_nanoseconds_i(request_nanoseconds),
      .request_malformed_i  (request_malformed),
      .converted_valid_o    (converted_valid),
      .converted_ready_i    (converted_ready),
      .converted_tag_o      (converted_tag),
      .converted_queue_o    (converted_queue),
      .converted_reason_o   (converted_reason),
      .converted_words_o    (converted_words),
      .converted_frame_o    (converted_frame),
      .converted_limit_o    (converted_limit),
      .busy_o               (convert_busy)
  );

  // ---------------------------------------------------------------------------
  // Sequencer, tables and windows
  // ---------------------------------------------------------------------------

  elw_cts_control #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_control (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rx_frame_i          (rx_frame_i),
      .timeline_restart_i  (timeline_restart_i),
      .snapshot_update_i   (snapshot_update_i),
      .snapshot_valid_i    (snapshot_i.valid),
      .time_blocked_o      (time_blocked),
      .seal_valid_i        (seal_valid_i),
      .seal_frame_i        (seal_frame_i),
      .seal_known_o        (seal_known),
      .seal_frame_o        (seal_frame),
      .base_known_o        (base_known),
      .base_frame_o        (base_frame),
      .base_last_o         (base_last),
      .base_moved_o        (base_moved),
      .sealed_fill_o       (sealed_fill),
      .sealed_drop_o       (sealed_drop),
      .drained_i           (drained),
      .hold_o              (hold),
      .exclusive_o         (exclusive),
      .blocks_urgent_i     (blocks_urgent),
      .blocks_changed_i    (blocks_changed),
      .blocks_stale_o      (blocks_stale),
      .commit_accepted_i   (commit_accepted_i),
      .commit_frame_i      (commit_frame_i),
      .commit_limit_valid_o(commit_limit_valid),
      .commit_limit_frame_o(commit_limit_frame),
      .boundary_known_o    (boundary_known),
      .boundary_o          (boundary),
      .commit_swap_i       (commit_swap_i),
      .stream_done_i       (stream_done),
      .commit_active_o     (commit_active),
      .match_start_o       (match_start),
      .match_done_i        (match_done),
      .retire_apply_o      (retire_apply),
      .install_start_o     (install_start),
      .install_done_i      (install_done),
      .capture_clear_o     (capture_clear),
      .sweep_start_o       (sweep_start),
      .sweep_retire_o      (sweep_retire),
      .sweep_channel_o     (sweep_channel),
      .sweep_dead_o        (sweep_dead),
      .sweep_clear_o       (sweep_clear),
      .sweep_sum_o         (sweep_sum),
      .sweep_sum_lane_o    (sweep_sum_lane),
      .sweep_sealed_o      (sweep_sealed),
      .sweep_base_o        (sweep_base),
      .sweep_done_i        (sweep_done)
  );

  elw_cts_regions #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_regions (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fh_entry_valid_i  (fh_entry_valid_i),
      .fh_entry_i        (fh_entry_i),
      .stream_done_o     (stream_done),
      .commit_active_i   (commit_active),
      .match_start_i     (match_start),
      .match_done_o      (match_done),
      .retire_apply_i    (retire_apply),
      .install_start_i   (install_start),
      .install_done_o    (install_done),
      .capture_clear_i   (capture_clear),
      .slot_valid_o      (slot_valid),
      .slot_queue_o      (slot_queue),
      .slot_known_o      (slot_known),
      .region_valid_o    (region_valid),
      .retire_mask_o     (retire_mask),
      .outstanding_zero_i(outstanding_zero),
      .slot_reset_o      (slot_reset),
      .slot_reset_index_o(slot_reset_index),
      .slot_reset_queue_o(slot_reset_queue),
      .desc_read_i       (desc_read || blocks_read),
      .desc_slot_i       (blocks_read ? blocks_slot : desc_slot),
      .desc_o            (desc),
      .boundary_known_i  (boundary_known),
      .boundary_i        (boundary),
      .lookup_entry_i    (lookup_entry),
      .lookup_frame_i    (lookup_frame),
      .lookup_valid_o    (lookup_valid),
      .lookup_slot_o     (lookup_slot),
      .lookup_region_o   (lookup_region),
      .lost_entry_i      (lost_entry),
      .lost_frame_i      (lost_frame),
      .lost_valid_o      (lost_valid),
      .lost_slot_o       (lost_slot),
      .lost_region_o     (lost_region)
  );

  elw_cts_windows #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_windows (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .timeline_restart_i (timeline_restart_i),
      .rx_frame_i         (rx_frame_i),
      .window_plan_valid_i(window_plan_valid_i),
      .window_plan_i      (window_plan_i),
      .frame_i            (pass_frame),
      .slices_o           (pass_slices)
  );

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      plan_frame[c] = window_plan_i[c].frame;
      lost_frame[c] = booking_lost_i[c].frame;
    end
  end

  elw_cts_blocks #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_blocks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .timeline_restart_i(timeline_restart_i),
      .rx_frame_i        (rx_frame_i),
      .drift_margin_i    (config_i.drift_margin),
      .commit_active_i   (commit_active),
      .regions_present_i (slot_known != '0),
      .plan_valid_i      (window_plan_valid_i),
      .plan_frame_i      (plan_frame),
      .eqd_hold_i        (eqd_hold_i),
      .pass_frame_o      (pass_frame),
      .slices_i          (pass_slices),
      .desc_free_i       (desc_free),
      .desc_read_o       (blocks_read),
      .desc_slot_o       (blocks_slot),
      .desc_i            (desc),
      .request_read_i    (desc_read),
      .request_slot_i    (desc_slot),
      .blocked_o         (blocked),
      .urgent_o          (blocks_urgent),
      .changed_o         (blocks_changed)
  );

  // ---------------------------------------------------------------------------
  // Booking store and credit
  // ---------------------------------------------------------------------------

  elw_cts_store #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .request_valid_i     (converted_valid),
      .request_ready_o     (converted_ready),
      .request_tag_i       (converted_tag),
      .request_queue_i     (converted_queue),
      .request_reason_i    (converted_reason),
      .request_words_i     (converted_words),
      .request_frame_i     (converted_frame),
      .request_limit_i     (converted_limit),
      .busy_o              (store_busy),
      .verdict_valid_o     (verdict_valid),
      .verdict_o           (verdict),
      .rx_frame_i          (rx_frame_i),
      .seal_valid_i        (seal_valid_i),
      .seal_known_i        (seal_known),
      .seal_frame_i        (seal_frame),
      .base_known_i        (base_known),
      .base_frame_i        (base_frame),
      .base_last_i         (base_last),
      .base_moved_i        (base_moved),
      .commit_accepted_i   (commit_accepted_i),
      .commit_frame_i      (commit_frame_i[RFRAME_W-1:0]),
      .commit_limit_valid_i(commit_limit_valid),
      .commit_limit_frame_i(commit_limit_frame),
      .blocked_i           (blocked),
      .blocked_stale_i     (blocks_stale),
      .slot_valid_i        (slot_valid),
      .slot_queue_i        (slot_queue),
      .slot_known_i        (slot_known),
      .region_valid_i      (region_valid),
      .retire_mask_i       (retire_mask),
      .desc_read_o         (desc_read),
      .desc_slot_o         (desc_slot),
      .desc_free_o         (desc_free),
      .desc_i              (desc),
      .rate_slot_o         (rate_slot),
      .rate_mirror_i       (rate_mirror),
      .rate_outstanding_i  (rate_outstanding),
      .admit_valid_o       (admit_valid),
      .admit_slot_o        (admit_slot),
      .admit_words_o       (admit_words),
      .sealed_valid_o      (sealed_valid),
      .sealed_slot_o       (sealed_slot),
      .sealed_words_o      (sealed_words),
      .release_valid_o     (release_valid),
      .release_slot_o      (release_slot),
      .release_words_o     (release_words),
      .booking_request_i   (booking_request_i),
      .booking_ref_i       (booking_ref_i),
      .booking_response_o  (booking_response_o),
      .booking_words_o     (booking_words_o),
      .lookup_entry_o      (lookup_entry),
      .lookup_frame_o      (lookup_frame),
      .lookup_valid_i      (lookup_valid),
      .lookup_slot_i       (lookup_slot),
      .lookup_region_i     (lookup_region),
      .exclusive_i         (exclusive),
      .sweep_start_i       (sweep_start),
      .sweep_retire_i      (sweep_retire),
      .sweep_channel_i     (sweep_channel),
      .sweep_dead_i        (sweep_dead),
      .sweep_clear_i       (sweep_clear),
      .sweep_sum_i         (sweep_sum),
      .sweep_sum_lane_i    (sweep_sum_lane),
      .sweep_sealed_i      (sweep_sealed),
      .sweep_base_i        (sweep_base),
      .sweep_done_o        (sweep_done),
      .booked_write_o      (booked_write),
      .booked_channel_o    (booked_channel),
      .booked_slot_o       (booked_slot),
      .booked_entry_o      (booked_entry),
      .booked_regions_o    (booked_regions),
      .booked_row_i        (booked_row),
      .miss_valid_o        (sweep_miss_valid),
      .miss_ready_i        (sweep_miss_ready),
      .miss_channel_o      (sweep_miss_channel),
      .miss_slot_o         (sweep_miss_slot),
      .miss_offset_o       (sweep_miss_offset),
      .miss_frame_o        (sweep_miss_frame)
  );

  // Take each released booking's owner with the release, one cycle after the miss walk names it
  always_ff @(posedge clk_i) begin
    release_queue_q <= sweep_miss_queue;
  end

  // Offset of the sealed frame from the base of the sweep's channel
  assign sealed_offset = $signed(OFFSET_W'(LANE_W'(sweep_sum_lane - sweep_base[LANE_W-1:0])));

  elw_cts_credit u_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_valid_i      (slot_valid),
      .slot_queue_i      (slot_queue),
      .slot_reset_i      (slot_reset),
      .slot_reset_index_i(slot_reset_index),
      .slot_reset_queue_i(slot_reset_queue),
      .outstanding_zero_o(outstanding_zero),
      .owed_zero_o       (owed_zero),
      .rate_slot_i       (rate_slot),
      .rate_mirror_o     (rate_mirror),
      .rate_outstanding_o(rate_outstanding),
      .admit_valid_i     (admit_valid),
      .admit_slot_i      (admit_slot),
      .admit_words_i     (admit_words),
      .sealed_valid_i    (sealed_valid),
      .sealed_queue_i    (sealed_queue),
      .sealed_words_i    (sealed_words),
      .release_valid_i   (release_valid),
      .release_slot_i    (release_slot),
      .release_queue_i   (release_queue_q),
      .release_words_i   (release_words),
      .fh_query_i        (fh_query_i),
      .fh_query_queue_i  (fh_query_queue_i),
      .fh_debit_words_o  (fh_debit_words_o),
      .fh_mirror_valid_i (fh_mirror_valid_i),
      .fh_mirror_i       (fh_mirror_i),
      .table_req_i       (table_req_i),
      .table_rsp_o       (table_rsp_o)
  );

  elw_cts_events #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sweep_miss_valid_i  (sweep_miss_valid),
      .sweep_miss_ready_o  (sweep_miss_ready),
      .sweep_miss_queue_i  (sweep_miss_queue),
      .sweep_miss_frame_i  (sweep_miss_frame),
      .booking_lost_valid_i(booking_lost_valid_i),
      .booking_lost_ready_o(booking_lost_ready_o),
      .booking_lost_i      (booking_lost_i),
      .lost_entry_o        (lost_entry),
      .lost_valid_i        (lost_valid),
      .lost_queue_i        (lost_queue),
      .lost_counted_o      (lost_counted),
      .miss_valid_o        (miss_valid_o),
      .miss_ready_i        (miss_ready_i),
      .miss_queue_o        (miss_queue_o),
      .event_o             (event_o)
  );

  // Resolve each dropped or lost booking to the queue that made it
  elw_cts_owners #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_owners (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .base_known_i    (base_known),
      .base_frame_i    (base_frame),
      .install_start_i (install_start),
      .boundary_i      (boundary),
      .change_valid_i  (slot_reset),
      .change_slot_i   (slot_reset_index),
      .change_queue_i  (slot_reset_queue),
      .slot_queue_i    (slot_queue),
      .miss_valid_i    (sweep_miss_valid),
      .miss_channel_i  (sweep_miss_channel),
      .miss_slot_i     (sweep_miss_slot),
      .miss_offset_i   (sweep_miss_offset),
      .miss_queue_o    (sweep_miss_queue),
      .sealed_channel_i(sweep_channel),
      .sealed_slot_i   (sealed_slot),
      .sealed_offset_i (sealed_offset),
      .sealed_queue_o  (sealed_queue),
      .lost_slot_i     (lost_slot),
      .lost_frame_i    (lost_frame),
      .lost_queue_o    (lost_queue)
  );

  elw_cts_sealed #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sealed (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fill_i         (sealed_fill),
      .drop_i         (sealed_drop),
      .seal_known_i   (seal_known),
      .seal_frame_i   (seal_frame),
      .sweep_write_i  (booked_write),
      .sweep_channel_i(booked_channel),
      .sweep_slot_i   (booked_slot),
      .sweep_entry_i  (booked_entry),
      .sweep_booked_i (booked_regions),
      .lost_valid_i   (lost_counted),
      .lost_frame_i   (lost_frame),
      .lost_slot_i    (lost_slot),
      .lost_region_i  (lost_region),
      .read_channel_i (booked_channel),
      .read_slot_i    (booked_slot),
      .read_row_o     (booked_row)
  );

  // ---------------------------------------------------------------------------
  // Verdict buffer
  // ---------------------------------------------------------------------------

  elw_fifo_sync #(
      .WIDTH($bits(verdict_rec_t)),
      .DEPTH(VERDICT_BUFFER_DEPTH)
  ) u_verdicts (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(verdict_valid),
      .wr_ready_o(verdict_room),
      .wr_data_i (verdict),
      .rd_valid_o(m_verdict_tvalid_o),
      .rd_ready_i(m_verdict_tready_i),
      .rd_data_o (verdict_head),
      .level_o   (verdict_level)
  );

  assign m_verdict_tdata_o = verdict_head;
  assign m_verdict_tlast_o = 1'b1;

  `ELW_ASSERT(verdict_has_room, clk_i, rst_ni, verdict_valid |-> verdict_room)
  `ELW_ASSERT_F(one_desc_reader, clk_i, rst_ni, !(desc_read && blocks_read))
  // Report no booking while no queue owes admitted words and no request is between the
  // store's issue and its verdict, whose admission the counts do not show yet
  assign fh_idle_o = (&outstanding_zero) && owed_zero && !store_busy;

  `ELW_ASSERT_F(in_flight_bound, clk_i, rst_ni, in_flight_q <= LEVEL_W'(VERDICT_BUFFER_DEPTH))
  `ELW_ASSERT_F(buffer_within_flight, clk_i, rst_ni, verdict_level <= in_flight_q)
  `ELW_ASSERT_STREAM(verdict_held, clk_i, rst_ni, m_verdict_tvalid_o, m_verdict_tready_i,
                     m_verdict_tdata_o)

endmodule
