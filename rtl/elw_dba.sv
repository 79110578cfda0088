// Pipelined tiered allocator

module elw_dba
  import elw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    parameter  int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned REFUND_PORTS = 2 * NUM_CHANNELS
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and tables
    input config_t        config_i,
    input onu_entry_t     onu_active_i    [    NUM_ONUS],
    input profile_entry_t profile_active_i[NUM_PROFILES],

    // Frame schedule
    input logic build_start_i,
    input frame_t build_frame_i,
    input logic timeline_restart_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Eligibility comes from the refill response, which carries the same entry
    input logic [NUM_QUEUES_P-1:0] queue_active_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fixed preload and budget from placement
    input  logic            [NUM_CHANNELS-1:0] preload_valid_i,
    output logic            [NUM_CHANNELS-1:0] preload_ready_o,
    input  fixed_preload_t                     preload_i      [NUM_CHANNELS],
    input  logic            [NUM_CHANNELS-1:0] budget_valid_i,
    input  channel_budget_t                    budget_i       [NUM_CHANNELS],
    input  logic            [    NUM_ONUS-1:0] blocked_onus_i [NUM_CHANNELS],
    input  logic            [    NUM_ONUS-1:0] held_onus_i    [NUM_CHANNELS],

    // Quiet slices in frame T, and the planned slices of later frames, per channel
    input  logic         [NUM_CHANNELS-1:0]      quiet_frame_i,
    input  logic         [NUM_CHANNELS-1:0]      window_plan_valid_i,
    input  window_plan_t                         window_plan_i      [NUM_CHANNELS],
    output logic         [NUM_CHANNELS-1:0][8:0] quiet_ahead_o,

    // Report ingest
    output logic                         rpt_lock_o,
    output logic                         demand_request_o,
    output queue_t                       demand_queue_o,
    input  logic          [DEMAND_W-1:0] demand_words_i,
    output logic                         inflight_add_valid_o,
    output inflight_add_t                inflight_add_o,

    // Token buckets
    input  logic           sla_busy_i,
    output logic           sla_request_o,
    output sla_req_t       sla_request_data_o,
    input  logic     [1:0] sla_interval_log2_i,
    input  logic           sla_response_i,
    input  sla_rsp_t       sla_response_data_i,

    // Cooperative path
    output logic                 fh_query_o,
    output queue_t               fh_query_queue_o,
    input  logic       [LEN_W:0] fh_debit_words_i,
    output logic                 fh_mirror_valid_o,
    output fh_mirror_t           fh_mirror_o,

    // Final sweep to placement
    output logic         [NUM_CHANNELS-1:0] sweep_valid_o,
    input  logic         [NUM_CHANNELS-1:0] sweep_ready_i,
    output sweep_grant_t                    sweep_o      [NUM_CHANNELS],

    // Refunds from placement and map
    input  logic    [REFUND_PORTS-1:0] refund_valid_i,
    output logic    [REFUND_PORTS-1:0] refund_ready_o,
    input  refund_t                    refund_i      [REFUND_PORTS],

    output event_t event_o
);

  `include "elw_assert.svh"

  localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P);
  localparam int unsigned OVERHEAD_W = 10;

  // Settings
  frame_t frame;
  logic [QUANTUM_W-1:0] quantum;
  logic [7:0] poll_interval;
  len_t poll_words;
  logic [OVERHEAD_W-1:0] overhead[NUM_PROFILES];
  logic build_clear;

  // Build abort and memory clear
  logic abort;
  logic cut;
  logic clear;
  logic clear_all;
  logic [INDEX_W-1:0] clear_queue;

  // Fixed preload
  logic preload_enable;
  logic preload_idle;
  refund_t preload_entry[NUM_CHANNELS];
  logic fixed_read;
  logic [INDEX_W-1:0] fixed_read_queue;
  logic [LEN_W:0] fixed_words;

  // Refill and assured pass
  logic assured_start;
  logic [INDEX_W-1:0] assured_first;
  logic pass_fixed_read;
  logic [INDEX_W-1:0] pass_fixed_queue;
  logic pass_last_read;
  logic [INDEX_W-1:0] pass_last_queue;
  frame_t last_frame;
  logic last_never;
  logic pass_sla_request;
  sla_req_t pass_sla_request_data;
  logic shortfall;
  logic [INDEX_W-1:0] shortfall_queue;
  logic pass_busy;

  // Rounds
  logic round_start;
  logic round_tier;
  logic [INDEX_W-1:0] round_first;
  logic last_round;
  logic scan_busy;
  logic round_issue;
  logic [INDEX_W-1:0] round_queue;
  logic granted;
  logic [INDEX_W-1:0] granted_queue;
  logic update_valid;
  logic update_set;
  logic update_tier;
  logic [INDEX_W-1:0] update_queue;

  // Grant unit
  logic grant_valid;
  onu_t grant_onu;
  len_t grant_want;
  logic [OVERHEAD_W-1:0] grant_overhead;
  logic [NUM_CHANNELS-1:0] grant_allowed;
  logic grant_home;
  logic [NUM_CHANNELS-1:0] grant_resident;
  logic result_valid;
  logic [NUM_CHANNELS-1:0][LEN_W-1:0] result_words;

  // Final sweep
  logic refund_hold;
  logic refund_idle;
  logic sweep_start;
  logic sweep_drained;
  logic sweep_done;
  logic sweep_read;
  logic [INDEX_W-1:0] sweep_queue;
  logic [NUM_CHANNELS-1:0][LEN_W-1:0] sweep_dynamic;
  logic [BURST_W-1:0] sweep_assured;
  onu_t sweep_onu;
  logic sweep_fronthaul;
  logic [LEN_W:0] refund_words;
  logic sweep_sla_request;
  sla_req_t sweep_sla_request_data;
  logic refund_clear;
  logic [INDEX_W-1:0] refund_clear_queue;

  // Quiet frames ahead
  logic [NUM_CHANNELS-1:0][2:0] advance;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  elw_dba_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .config_i          (config_i),
      .profile_active_i  (profile_active_i),
      .build_start_i     (build_start_i),
      .build_frame_i     (build_frame_i),
      .timeline_restart_i(timeline_restart_i),
      .budget_valid_i    (budget_valid_i),
      .sla_busy_i        (sla_busy_i),
      .frame_o           (frame),
      .quantum_o         (quantum),
      .poll_interval_o   (poll_interval),
      .poll_words_o      (poll_words),
      .overhead_o        (overhead),
      .build_clear_o     (build_clear),
      .rpt_lock_o        (rpt_lock_o),
      .abort_o           (abort),
      .cut_o             (cut),
      .clear_o           (clear),
      .clear_all_o       (clear_all),
      .clear_queue_o     (clear_queue),
      .preload_enable_o  (preload_enable),
      .preload_idle_i    (preload_idle),
      .assured_start_o   (assured_start),
      .assured_first_o   (assured_first),
      .shortfall_i       (shortfall),
      .shortfall_queue_i (shortfall_queue),
      .pass_busy_i       (pass_busy),
      .round_start_o     (round_start),
      .round_tier_o      (round_tier),
      .round_first_o     (round_first),
      .last_round_o      (last_round),
      .scan_busy_i       (scan_busy),
      .granted_i         (granted),
      .granted_queue_i   (granted_queue),
      .refund_hold_o     (refund_hold),
      .refund_idle_i     (refund_idle),
      .sweep_start_o     (sweep_start),
      .sweep_drained_i   (sweep_drained),
      .sweep_done_i      (sweep_done)
  );

  // ---------------------------------------------------------------------------
  // Fixed words per build
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      preload_entry[c].queue = preload_i[c].queue;
      preload_entry[c].words = preload_i[c].words;
    end
  end

  assign fixed_read = pass_fixed_read || sweep_read;
  assign fixed_read_queue = sweep_read ? sweep_queue : pass_fixed_queue;

  elw_dba_accum #(
      .PORTS       (NUM_CHANNELS),
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_fixed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (preload_enable),
      .valid_i      (preload_valid_i),
      .ready_o      (preload_ready_o),
      .entry_i      (preload_entry),
      .read_i       (fixed_read),
      .read_clear_i (sweep_read),
      .read_queue_i (fixed_read_queue),
      .words_o      (fixed_words),
      .clear_i      (clear),
      .clear_queue_i(clear_queue),
      .flush_i      (abort),
      .idle_o       (preload_idle)
  );

  // ---------------------------------------------------------------------------
  // Refund accumulator
  // ---------------------------------------------------------------------------

  // Clear each entry when its debit leaves, so a cut sweep keeps the refunds it has not netted
  assign refund_clear = clear_all || (sweep_sla_request && !abort);
  assign refund_clear_queue = clear_all ? clear_queue : INDEX_W'(sweep_sla_request_data.queue);

  elw_dba_accum #(
      .PORTS       (REFUND_PORTS),
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_refund (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (!refund_hold),
      .valid_i      (refund_valid_i),
      .ready_o      (refund_ready_o),
      .entry_i      (refund_i),
      .read_i       (sweep_read),
      .read_clear_i (1'b0),
      .read_queue_i (sweep_queue),
      .words_o      (refund_words),
      .clear_i      (refund_clear),
      .clear_queue_i(refund_clear_queue),
      .flush_i      (1'b0),
      .idle_o       (refund_idle)
  );

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------

  elw_dba_pass #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_pass (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .frame_i            (frame),
      .quantum_i          (quantum),
      .poll_interval_i    (poll_interval),
      .poll_words_i       (poll_words),
      .overhead_i         (overhead),
      .onu_active_i       (onu_active_i),
      .blocked_onus_i     (blocked_onus_i),
      .held_onus_i        (held_onus_i),
      .quiet_frame_i      (quiet_frame_i),
      .assured_start_i    (assured_start),
      .assured_first_i    (assured_first),
      .interval_log2_i    (sla_interval_log2_i),
      .advance_i          (advance),
      .fixed_read_o       (pass_fixed_read),
      .fixed_queue_o      (pass_fixed_queue),
      .fixed_words_i      (fixed_words),
      .last_read_o        (pass_last_read),
      .last_queue_o       (pass_last_queue),
      .last_frame_i       (last_frame),
      .last_never_i       (last_never),
      .demand_request_o   (demand_request_o),
      .demand_queue_o     (demand_queue_o),
      .demand_words_i     (demand_words_i),
      .sla_request_o      (pass_sla_request),
      .sla_request_data_o (pass_sla_request_data),
      .sla_response_i     (sla_response_i),
      .sla_response_data_i(sla_response_data_i),
      .shortfall_o        (shortfall),
      .shortfall_queue_o  (shortfall_queue),
      .round_issue_i      (round_issue),
      .round_queue_i      (round_queue),
      .last_round_i       (last_round),
      .granted_o          (granted),
      .granted_queue_o    (granted_queue),
      .update_valid_o     (update_valid),
      .update_set_o       (update_set),
      .update_tier_o      (update_tier),
      .update_queue_o     (update_queue),
      .grant_valid_o      (grant_valid),
      .grant_onu_o        (grant_onu),
      .grant_want_o       (grant_want),
      .grant_overhead_o   (grant_overhead),
      .grant_allowed_o    (grant_allowed),
      .grant_home_o       (grant_home),
      .grant_resident_o   (grant_resident),
      .grant_valid_i      (result_valid),
      .grant_words_i      (result_words),
      .sweep_read_i       (sweep_read),
      .sweep_queue_i      (sweep_queue),
      .sweep_dynamic_o    (sweep_dynamic),
      .sweep_assured_o    (sweep_assured),
      .sweep_onu_o        (sweep_onu),
      .sweep_fronthaul_o  (sweep_fronthaul),
      .abort_i            (abort),
      .clear_i            (clear),
      .clear_queue_i      (clear_queue),
      .busy_o             (pass_busy)
  );

  elw_dba_scan #(
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .clear_i       (build_clear),
      .update_valid_i(update_valid),
      .update_set_i  (update_set),
      .update_tier_i (update_tier),
      .update_queue_i(update_queue),
      .start_i       (round_start),
      .start_tier_i  (round_tier),
      .start_queue_i (round_first),
      .issue_o       (round_issue),
      .issue_queue_o (round_queue),
      .busy_o        (scan_busy)
  );

  elw_dba_grant #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_grant (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (abort),
      .clear_i           (build_clear),
      .sum_load_i        (assured_start),
      .budget_valid_i    (budget_valid_i),
      .budget_i          (budget_i),
      .request_valid_i   (grant_valid),
      .request_onu_i     (grant_onu),
      .request_want_i    (grant_want),
      .request_overhead_i(grant_overhead),
      .request_allowed_i (grant_allowed),
      .request_home_i    (grant_home),
      .request_resident_i(grant_resident),
      .result_valid_o    (result_valid),
      .result_words_o    (result_words)
  );

  // ---------------------------------------------------------------------------
  // Final sweep
  // ---------------------------------------------------------------------------

  elw_dba_sweep #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_sweep (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .frame_i             (frame),
      .start_i             (sweep_start),
      .abort_i             (abort),
      .read_o              (sweep_read),
      .read_queue_o        (sweep_queue),
      .dynamic_i           (sweep_dynamic),
      .assured_i           (sweep_assured),
      .onu_i               (sweep_onu),
      .fronthaul_i         (sweep_fronthaul),
      .fixed_words_i       (fixed_words),
      .refund_words_i      (refund_words),
      .fh_query_o          (fh_query_o),
      .fh_query_queue_o    (fh_query_queue_o),
      .fh_debit_words_i    (fh_debit_words_i),
      .fh_mirror_valid_o   (fh_mirror_valid_o),
      .fh_mirror_o         (fh_mirror_o),
      .sla_request_o       (sweep_sla_request),
      .sla_request_data_o  (sweep_sla_request_data),
      .sla_response_i      (sla_response_i),
      .sla_response_data_i (sla_response_data_i),
      .inflight_add_valid_o(inflight_add_valid_o),
      .inflight_add_o      (inflight_add_o),
      .sweep_valid_o       (sweep_valid_o),
      .sweep_ready_i       (sweep_ready_i),
      .sweep_o             (sweep_o),
      .last_read_i         (pass_last_read),
      .last_read_queue_i   (pass_last_queue),
      .last_frame_o        (last_frame),
      .last_never_o        (last_never),
      .clear_i             (clear),
      .clear_queue_i       (clear_queue),
      .drained_o           (sweep_drained),
      .done_o              (sweep_done)
  );

  // ---------------------------------------------------------------------------
  // Quiet frames ahead
  // ---------------------------------------------------------------------------

  elw_dba_ahead #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ahead (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .build_start_i      (build_start_i),
      .build_frame_i      (build_frame_i),
      .timeline_restart_i (timeline_restart_i),
      .window_plan_valid_i(window_plan_valid_i),
      .window_plan_i      (window_plan_i),
      .sample_i           (assured_start),
      .interval_log2_i    (sla_interval_log2_i),
      .advance_o          (advance),
      .quiet_o            (quiet_ahead_o)
  );

  // Share the bucket port between refill and debit
  assign sla_request_o = pass_sla_request || sweep_sla_request;
  assign sla_request_data_o = sweep_sla_request ? sweep_sla_request_data : pass_sla_request_data;

  assign event_o = '0;

  // Neighbour contracts
  `ELW_ASSERT(bucket_port_shared, clk_i, rst_ni, !(pass_sla_request && sweep_sla_request))
  `ELW_ASSERT(bucket_queue_alternates, clk_i, rst_ni, (sla_request_o && $past(sla_request_o)
                                                      ) |-> (sla_request_data_o.queue != $past
                                                      (sla_request_data_o.queue)))
  `ELW_ASSERT(demand_under_lock, clk_i, rst_ni, demand_request_o |-> rpt_lock_o)
  `ELW_ASSERT(inflight_under_lock, clk_i, rst_ni, inflight_add_valid_o |-> rpt_lock_o)
  `ELW_ASSERT(refill_after_busy, clk_i, rst_ni, !(pass_sla_request && sla_busy_i))
  `ELW_ASSERT(refund_held_in_sweep, clk_i, rst_ni, sweep_read |-> !(|refund_ready_o))
  `ELW_ASSERT(preload_before_budget, clk_i, rst_ni,
              (|(preload_valid_i & preload_ready_o)) |-> !assured_start)
  `ELW_ASSERT_KNOWN(lock_known, clk_i, rst_ni, rpt_lock_o)

  // Write nothing of a cut build from the restart cycle until the next build start, but for a
  // bucket request in the restart cycle, which the bucket reset overwrites

  `ELW_ASSERT(cut_no_sweep_record, clk_i, rst_ni, (abort || cut) |-> !(|sweep_valid_o))
  `ELW_ASSERT(cut_no_debit, clk_i, rst_ni, cut |-> !sweep_sla_request)
  `ELW_ASSERT(cut_no_refill, clk_i, rst_ni, cut |-> !pass_sla_request)
  `ELW_ASSERT(cut_no_inflight_add, clk_i, rst_ni, (abort || cut) |-> !inflight_add_valid_o)
  `ELW_ASSERT(cut_no_mirror, clk_i, rst_ni, (abort || cut) |-> !fh_mirror_valid_o)
  `ELW_ASSERT(cut_no_query, clk_i, rst_ni, (abort || cut) |-> !fh_query_o)
  `ELW_ASSERT(cut_no_grant, clk_i, rst_ni, cut |-> !(grant_valid || result_valid || round_issue))
  `ELW_ASSERT(cut_no_lock, clk_i, rst_ni, cut |-> !rpt_lock_o)

endmodule
