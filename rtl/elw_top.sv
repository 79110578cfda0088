// Elwha-DBA top level

module elw_top
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    // Clocks and resets
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_word_i,
    input logic rst_word_ni,

    // AXI4-Lite slave, core domain
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    // Upstream framer records per channel, core domain
    input  logic [NUM_CHANNELS-1:0]       s_report_tvalid_i,
    output logic [NUM_CHANNELS-1:0]       s_report_tready_o,
    input  logic [NUM_CHANNELS-1:0][63:0] s_report_tdata_i,
    input  logic [NUM_CHANNELS-1:0]       s_report_tlast_i,

    // Cooperative requests from the distributed unit, core domain
    input  logic        s_coop_tvalid_i,
    output logic        s_coop_tready_o,
    input  logic [63:0] s_coop_tdata_i,
    input  logic        s_coop_tlast_i,

    // Verdicts to the distributed unit, core domain
    output logic        m_verdict_tvalid_o,
    input  logic        m_verdict_tready_i,
    output logic [63:0] m_verdict_tdata_o,
    output logic        m_verdict_tlast_o,

    // Grant maps per channel to the downstream framer, core domain
    output logic [NUM_CHANNELS-1:0]       m_grant_tvalid_o,
    input  logic [NUM_CHANNELS-1:0]       m_grant_tready_i,
    output logic [NUM_CHANNELS-1:0][63:0] m_grant_tdata_o,
    output logic [NUM_CHANNELS-1:0]       m_grant_tlast_o,

    // Burst-mode receiver control per channel, word domain
    output logic [NUM_CHANNELS-1:0] phy_rx_reset_o,
    output logic [NUM_CHANNELS-1:0] phy_agc_reset_o,
    output logic [NUM_CHANNELS-1:0] phy_cdr_lock_o,
    input  logic [NUM_CHANNELS-1:0] phy_delimiter_i,

    // Time, word domain
    input  logic                    pps_i,
    input  logic                    tod_load_valid_i,
    input  logic        [SEC_W-1:0] tod_load_seconds_i,
    input  logic        [ NS_W-1:0] tod_load_nanoseconds_i,
    input  logic                    tod_step_valid_i,
    input  logic signed [     31:0] tod_step_ns_i,
    input  logic                    tod_slew_valid_i,
    input  logic signed [     31:0] tod_slew_ns_i,
    input  logic                    tod_trim_valid_i,
    input  logic signed [     31:0] tod_trim_i,
    output logic                    frame_start_o,
    output frame_t                  word_frame_o,
    output word_t                   word_count_o,

    // Interrupt, core domain
    output logic irq_o
);

  localparam int unsigned REFUND_PORTS = 2 * NUM_CHANNELS;
  localparam int unsigned EVENT_SOURCES = 6 + 3 * NUM_CHANNELS;
  localparam int unsigned EVENT_REGS = 0;
  localparam int unsigned EVENT_TOD = 1;
  localparam int unsigned EVENT_RPT = 2;
  localparam int unsigned EVENT_SLA = 3;
  localparam int unsigned EVENT_DBA = 4;
  localparam int unsigned EVENT_CTS = 5;
  localparam int unsigned EVENT_PLC = 6;
  localparam int unsigned EVENT_MAP = 6 + NUM_CHANNELS;
  localparam int unsigned EVENT_RNG = 6 + 2 * NUM_CHANNELS;

  if (CROSSING_FIFO_DEPTH != 2 ** $clog2(CROSSING_FIFO_DEPTH)) begin : g_crossing_check
    $error("the clock-crossing FIFO depth must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  logic rst_core_n;
  logic rst_word_n;

  elw_reset_sync u_core_reset_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_core_n)
  );

  elw_reset_sync u_word_reset_sync (
      .clk_i (clk_word_i),
      .rst_ni(rst_word_ni),
      .rst_no(rst_word_n)
  );

  // ---------------------------------------------------------------------------
  // Shared core signals
  // ---------------------------------------------------------------------------

  config_t config_active;
  config_t config_shadow;
  onu_entry_t onu_active[NUM_ONUS];
  onu_entry_t onu_shadow[NUM_ONUS];
  profile_entry_t profile_active[NUM_PROFILES];
  profile_entry_t profile_shadow[NUM_PROFILES];

  logic frame_tick;
  frame_t tick_frame;
  frame_t rx_frame;
  snapshot_t snapshot;
  logic snapshot_update;
  logic step_pending;
  logic word_up;
  logic timeline_restart;
  logic timeline_live;
  logic commit_swap;
  logic check_start;
  frame_t check_frame;
  logic commit_accepted;
  frame_t commit_frame;
  logic [CHECK_PORTS-1:0] check_done;
  commit_status_e check_status[CHECK_PORTS];
  logic build_start;
  frame_t build_frame;
  logic ranging_request;
  onu_t ranging_onu;
  logic ranging_channel;
  logic [NUM_CHANNELS-1:0] ranging_full;
  logic [15:0] window_deferred[NUM_CHANNELS];
  logic [15:0] window_forced[NUM_CHANNELS];
  logic [15:0] items_suspended[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] quiet_frame;
  logic [1:0] sla_interval_log2;
  logic [NUM_ONUS-1:0][3:0] assured_phases;
  logic [NUM_CHANNELS-1:0] window_plan_valid;
  window_plan_t window_plan[NUM_CHANNELS];
  logic [ENTRY_W:0] channel_periodic_used[NUM_CHANNELS];
  logic [RESERVE_W-1:0] channel_periodic_reserve[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] channel_periodic_done;

  table_req_t table_req;
  table_rsp_t table_rsp[TABLE_PORTS];

  event_t event_bus[EVENT_SOURCES];

  logic [NUM_QUEUES-1:0] queue_active;

  logic [NUM_CHANNELS-1:0] channel_fixed_valid;
  logic [NUM_CHANNELS-1:0] channel_fixed_ready;
  queue_t channel_fixed_queue[NUM_CHANNELS];
  len_t channel_fixed_length[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] channel_fixed_done;
  logic fixed_valid;
  logic fixed_ready;
  queue_t fixed_queue;
  len_t fixed_length;
  logic fixed_done;

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------

  elw_regs #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_regs (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_core_n),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awprot_i   (s_axil_awprot_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arprot_i   (s_axil_arprot_i),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .frame_tick_i      (frame_tick),
      .tick_frame_i      (tick_frame),
      .snapshot_i        (snapshot),
      .word_up_i         (word_up),
      .timeline_restart_i(timeline_restart),
      .config_o          (config_active),
      .config_shadow_o   (config_shadow),
      .onu_active_o      (onu_active),
      .onu_shadow_o      (onu_shadow),
      .profile_active_o  (profile_active),
      .profile_shadow_o  (profile_shadow),
      .rx_frame_o        (rx_frame),
      .check_start_o     (check_start),
      .check_frame_o     (check_frame),
      .check_done_i      (check_done),
      .check_status_i    (check_status),
      .commit_accepted_o (commit_accepted),
      .commit_frame_o    (commit_frame),
      .commit_swap_o     (commit_swap),
      .build_start_o     (build_start),
      .build_frame_o     (build_frame),
      .ranging_request_o (ranging_request),
      .ranging_onu_o     (ranging_onu),
      .ranging_channel_o (ranging_channel),
      .ranging_full_i    (ranging_full),
      .window_deferred_i (window_deferred),
      .window_forced_i   (window_forced),
      .items_suspended_i (items_suspended),
      .table_req_o       (table_req),
      .table_rsp_i       (table_rsp),
      .event_o           (event_bus[EVENT_REGS])
  );

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  elw_tod u_tod (
      .clk_word_i            (clk_word_i),
      .rst_word_ni           (rst_word_n),
      .clk_core_i            (clk_core_i),
      .rst_core_ni           (rst_core_n),
      .pps_i                 (pps_i),
      .tod_load_valid_i      (tod_load_valid_i),
      .tod_load_seconds_i    (tod_load_seconds_i),
      .tod_load_nanoseconds_i(tod_load_nanoseconds_i),
      .tod_step_valid_i      (tod_step_valid_i),
      .tod_step_ns_i         (tod_step_ns_i),
      .tod_slew_valid_i      (tod_slew_valid_i),
      .tod_slew_ns_i         (tod_slew_ns_i),
      .tod_trim_valid_i      (tod_trim_valid_i),
      .tod_trim_i            (tod_trim_i),
      .frame_start_o         (frame_start_o),
      .word_frame_o          (word_frame_o),
      .word_count_o          (word_count_o),
      .frame_tick_o          (frame_tick),
      .tick_frame_o          (tick_frame),
      .snapshot_o            (snapshot),
      .snapshot_update_o     (snapshot_update),
      .step_pending_o        (step_pending),
      .word_up_o             (word_up),
      .timeline_restart_o    (timeline_restart),
      .timeline_live_o       (timeline_live),
      .event_o               (event_bus[EVENT_TOD])
  );

  // ---------------------------------------------------------------------------
  // Allocation path
  // ---------------------------------------------------------------------------

  logic rpt_lock;
  logic demand_request;
  queue_t demand_queue;
  logic [DEMAND_W-1:0] demand_words;
  logic inflight_add_valid;
  inflight_add_t inflight_add;
  logic used_valid;
  logic used_ready;
  byte_count_t used_bytes;

  elw_rpt #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rpt (
      .clk_i               (clk_core_i),
      .rst_ni              (rst_core_n),
      .config_i            (config_active),
      .rx_frame_i          (rx_frame),
      .frame_tick_i        (frame_tick),
      .timeline_restart_i  (timeline_restart),
      .queue_active_i      (queue_active),
      .s_report_tvalid_i   (s_report_tvalid_i),
      .s_report_tready_o   (s_report_tready_o),
      .s_report_tdata_i    (s_report_tdata_i),
      .s_report_tlast_i    (s_report_tlast_i),
      .lock_i              (rpt_lock),
      .demand_request_i    (demand_request),
      .demand_queue_i      (demand_queue),
      .demand_words_o      (demand_words),
      .inflight_add_valid_i(inflight_add_valid),
      .inflight_add_i      (inflight_add),
      .used_valid_o        (used_valid),
      .used_ready_i        (used_ready),
      .used_o              (used_bytes),
      .table_req_i         (table_req),
      .table_rsp_o         (table_rsp[TPORT_RPT]),
      .event_o             (event_bus[EVENT_RPT])
  );

  logic sla_request;
  sla_req_t sla_req;
  logic sla_response;
  sla_rsp_t sla_rsp;
  logic sla_busy;

  elw_sla #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sla (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_core_n),
      .onu_active_i      (onu_active),
      .onu_shadow_i      (onu_shadow),
      .config_shadow_i   (config_shadow),
      .profile_shadow_i  (profile_shadow),
      .timeline_restart_i(timeline_restart),
      .check_start_i     (check_start),
      .check_done_o      (check_done[CHECK_SLA]),
      .check_status_o    (check_status[CHECK_SLA]),
      .commit_swap_i     (commit_swap),
      .queue_active_o    (queue_active),
      .busy_o            (sla_busy),
      .fixed_valid_i     (fixed_valid),
      .fixed_ready_o     (fixed_ready),
      .fixed_queue_i     (fixed_queue),
      .fixed_length_i    (fixed_length),
      .fixed_done_i      (fixed_done),
      .periodic_used_i   (channel_periodic_used),
      .periodic_reserve_i(channel_periodic_reserve),
      .periodic_done_i   (channel_periodic_done),
      .request_i         (sla_request),
      .request_data_i    (sla_req),
      .interval_log2_o   (sla_interval_log2),
      .assured_phases_o  (assured_phases),
      .response_o        (sla_response),
      .response_data_o   (sla_rsp),
      .table_req_i       (table_req),
      .table_rsp_o       (table_rsp[TPORT_SLA]),
      .event_o           (event_bus[EVENT_SLA])
  );

  logic [NUM_CHANNELS-1:0] preload_valid;
  logic [NUM_CHANNELS-1:0] preload_ready;
  fixed_preload_t preload[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] budget_valid;
  channel_budget_t budget[NUM_CHANNELS];
  logic [NUM_ONUS-1:0] blocked_onus[NUM_CHANNELS];
  logic [NUM_ONUS-1:0] eqd_hold[NUM_CHANNELS];
  logic [NUM_ONUS-1:0] held_onus[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0][8:0] quiet_ahead;
  logic fh_idle;
  logic [NUM_CHANNELS-1:0] sweep_valid;
  logic [NUM_CHANNELS-1:0] sweep_ready;
  sweep_grant_t sweep[NUM_CHANNELS];
  logic [REFUND_PORTS-1:0] refund_valid;
  logic [REFUND_PORTS-1:0] refund_ready;
  refund_t refund[REFUND_PORTS];
  logic fh_query;
  queue_t fh_query_queue;
  logic [LEN_W:0] fh_debit_words;
  logic fh_mirror_valid;
  fh_mirror_t fh_mirror;

  elw_dba #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dba (
      .clk_i               (clk_core_i),
      .rst_ni              (rst_core_n),
      .config_i            (config_active),
      .onu_active_i        (onu_active),
      .profile_active_i    (profile_active),
      .build_start_i       (build_start),
      .build_frame_i       (build_frame),
      .timeline_restart_i  (timeline_restart),
      .queue_active_i      (queue_active),
      .preload_valid_i     (preload_valid),
      .preload_ready_o     (preload_ready),
      .preload_i           (preload),
      .budget_valid_i      (budget_valid),
      .budget_i            (budget),
      .blocked_onus_i      (blocked_onus),
      .held_onus_i         (held_onus),
      .quiet_frame_i       (quiet_frame),
      .window_plan_valid_i (window_plan_valid),
      .window_plan_i       (window_plan),
      .quiet_ahead_o       (quiet_ahead),
      .sla_interval_log2_i (sla_interval_log2),
      .rpt_lock_o          (rpt_lock),
      .demand_request_o    (demand_request),
      .demand_queue_o      (demand_queue),
      .demand_words_i      (demand_words),
      .inflight_add_valid_o(inflight_add_valid),
      .inflight_add_o      (inflight_add),
      .sla_busy_i          (sla_busy),
      .sla_request_o       (sla_request),
      .sla_request_data_o  (sla_req),
      .sla_response_i      (sla_response),
      .sla_response_data_i (sla_rsp),
      .fh_query_o          (fh_query),
      .fh_query_queue_o    (fh_query_queue),
      .fh_debit_words_i    (fh_debit_words),
      .fh_mirror_valid_o   (fh_mirror_valid),
      .fh_mirror_o         (fh_mirror),
      .sweep_valid_o       (sweep_valid),
      .sweep_ready_i       (sweep_ready),
      .sweep_o             (sweep),
      .refund_valid_i      (refund_valid),
      .refund_ready_o      (refund_ready),
      .refund_i            (refund),
      .event_o             (event_bus[EVENT_DBA])
  );

  // ---------------------------------------------------------------------------
  // Cooperative path
  // ---------------------------------------------------------------------------

  logic [NUM_CHANNELS-1:0] fh_entry_valid;
  logic [NUM_CHANNELS-1:0] fh_commit_valid;
  fh_entry_t fh_entry[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] seal_valid;
  frame_t seal_frame[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] booking_request;
  booking_ref_t booking_ref[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] booking_response;
  len_t booking_words[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] booking_lost_valid;
  logic [NUM_CHANNELS-1:0] booking_lost_ready;
  booking_ref_t booking_lost[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] map_restart_hold;
  logic miss_valid;
  logic miss_ready;
  queue_t miss_queue;

  elw_cts #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cts (
      .clk_i               (clk_core_i),
      .rst_ni              (rst_core_n),
      .config_i            (config_active),
      .snapshot_i          (snapshot),
      .snapshot_update_i   (snapshot_update),
      .step_pending_i      (step_pending),
      .timeline_restart_i  (timeline_restart),
      .rx_frame_i          (rx_frame),
      .commit_accepted_i   (commit_accepted),
      .commit_frame_i      (commit_frame),
      .commit_swap_i       (commit_swap),
      .s_coop_tvalid_i     (s_coop_tvalid_i),
      .s_coop_tready_o     (s_coop_tready_o),
      .s_coop_tdata_i      (s_coop_tdata_i),
      .s_coop_tlast_i      (s_coop_tlast_i),
      .m_verdict_tvalid_o  (m_verdict_tvalid_o),
      .m_verdict_tready_i  (m_verdict_tready_i),
      .m_verdict_tdata_o   (m_verdict_tdata_o),
      .m_verdict_tlast_o   (m_verdict_tlast_o),
      .fh_entry_valid_i    (fh_entry_valid),
      .fh_entry_i          (fh_entry),
      .window_plan_valid_i (window_plan_valid),
      .window_plan_i       (window_plan),
      .eqd_hold_i          (eqd_hold),
      .fh_idle_o           (fh_idle),
      .seal_valid_i        (seal_valid),
      .seal_frame_i        (seal_frame),
      .booking_request_i   (booking_request),
      .booking_ref_i       (booking_ref),
      .booking_response_o  (booking_response),
      .booking_words_o     (booking_words),
      .booking_lost_valid_i(booking_lost_valid),
      .booking_lost_ready_o(booking_lost_ready),
      .booking_lost_i      (booking_lost),
      .map_restart_hold_i  (map_restart_hold),
      .fh_query_i          (fh_query),
      .fh_query_queue_i    (fh_query_queue),
      .fh_debit_words_o    (fh_debit_words),
      .fh_mirror_valid_i   (fh_mirror_valid),
      .fh_mirror_i         (fh_mirror),
      .miss_valid_o        (miss_valid),
      .miss_ready_i        (miss_ready),
      .miss_queue_o        (miss_queue),
      .table_req_i         (table_req),
      .table_rsp_o         (table_rsp[TPORT_CTS]),
      .event_o             (event_bus[EVENT_CTS])
  );

  // ---------------------------------------------------------------------------
  // Per-channel placement, map, equalization and receiver
  // ---------------------------------------------------------------------------

  logic [NUM_CHANNELS-1:0] granted_valid;
  logic [NUM_CHANNELS-1:0] granted_ready;
  byte_count_t granted[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] rx_event_valid;
  rx_event_t rx_event[NUM_CHANNELS];

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel

    logic slices_valid;
    frame_slices_t slices_prev;
    frame_slices_t slices_this;
    frame_slices_t slices_next;
    logic build_valid;
    logic build_ready;
    map_entry_t build_entry;
    logic build_last;
    logic eqd_valid;
    logic eqd_ready;
    map_eqd_t eqd_record;
    logic eqd_last;
    logic map_commit_valid;
    map_commit_t map_commit;
    logic expect_write_valid;
    logic expect_write_ready;
    expect_rec_t expect_write;
    logic expect_read_valid;
    logic expect_read_ready;
    expect_rec_t expect_read;
    logic rx_write_valid;
    logic rx_write_ready;
    rx_event_t rx_write;
    logic core_up;

    assign channel_periodic_done[ch] = check_done[CHECK_PLC+ch];

    elw_plc #(
        .CHANNEL(ch)
    ) u_plc (
        .clk_i             (clk_core_i),
        .rst_ni            (rst_core_n),
        .config_i          (config_active),
        .config_shadow_i   (config_shadow),
        .onu_active_i      (onu_active),
        .onu_shadow_i      (onu_shadow),
        .profile_active_i  (profile_active),
        .profile_shadow_i  (profile_shadow),
        .check_start_i     (check_start),
        .check_frame_i     (check_frame),
        .check_done_o      (check_done[CHECK_PLC+ch]),
        .check_status_o    (check_status[CHECK_PLC+ch]),
        .commit_accepted_i (commit_accepted),
        .commit_frame_i    (commit_frame),
        .commit_swap_i     (commit_swap),
        .fixed_valid_o     (channel_fixed_valid[ch]),
        .fixed_ready_i     (channel_fixed_ready[ch]),
        .fixed_queue_o     (channel_fixed_queue[ch]),
        .fixed_length_o    (channel_fixed_length[ch]),
        .fixed_done_o      (channel_fixed_done[ch]),
        .periodic_used_o   (channel_periodic_used[ch]),
        .periodic_reserve_o(channel_periodic_reserve[ch]),
        .build_start_i     (build_start),
        .build_frame_i     (build_frame),
        .timeline_restart_i(timeline_restart),
        .slices_valid_i    (slices_valid),
        .slices_prev_i     (slices_prev),
        .slices_this_i     (slices_this),
        .slices_next_i     (slices_next),
        .suspended_count_o (items_suspended[ch]),
        .blocked_onus_i    (blocked_onus[ch]),
        .preload_valid_o   (preload_valid[ch]),
        .preload_ready_i   (preload_ready[ch]),
        .preload_o         (preload[ch]),
        .budget_valid_o    (budget_valid[ch]),
        .budget_o          (budget[ch]),
        .sweep_valid_i     (sweep_valid[ch]),
        .sweep_ready_o     (sweep_ready[ch]),
        .sweep_i           (sweep[ch]),
        .refund_valid_o    (refund_valid[ch]),
        .refund_ready_i    (refund_ready[ch]),
        .refund_o          (refund[ch]),
        .build_valid_o     (build_valid),
        .build_ready_i     (build_ready),
        .build_o           (build_entry),
        .build_last_o      (build_last),
        .fh_entry_valid_o  (fh_entry_valid[ch]),
        .fh_commit_valid_o (fh_commit_valid[ch]),
        .fh_entry_o        (fh_entry[ch]),
        .table_req_i       (table_req),
        .table_rsp_o       (table_rsp[TPORT_PLC+ch]),
        .event_o           (event_bus[EVENT_PLC+ch])
    );

    elw_rng #(
        .CHANNEL(ch)
    ) u_rng (
        .clk_i              (clk_core_i),
        .rst_ni             (rst_core_n),
        .config_i           (config_active),
        .config_shadow_i    (config_shadow),
        .onu_active_i       (onu_active),
        .profile_active_i   (profile_active),
        .rx_frame_i         (rx_frame),
        .frame_tick_i       (frame_tick),
        .timeline_restart_i (timeline_restart),
        .build_start_i      (build_start),
        .build_frame_i      (build_frame),
        .commit_accepted_i  (commit_accepted),
        .commit_frame_i     (commit_frame),
        .commit_swap_i      (commit_swap),
        .ranging_request_i  (ranging_request && (ranging_channel == 1'(ch))),
        .ranging_onu_i      (ranging_onu),
        .slices_valid_o     (slices_valid),
        .slices_prev_o      (slices_prev),
        .slices_this_o      (slices_this),
        .slices_next_o      (slices_next),
        .quiet_this_o       (quiet_frame[ch]),
        .fh_entry_valid_i   (fh_entry_valid[ch]),
        .fh_commit_valid_i  (fh_commit_valid[ch]),
        .fh_entry_i         (fh_entry[ch]),
        .ranging_full_o     (ranging_full[ch]),
        .deferred_count_o   (window_deferred[ch]),
        .forced_count_o     (window_forced[ch]),
        .blocked_onus_o     (blocked_onus[ch]),
        .eqd_hold_o         (eqd_hold[ch]),
        .fh_idle_i          (fh_idle),
        .interval_log2_i    (sla_interval_log2),
        .assured_phases_i   (assured_phases),
        .quiet_ahead_i      (quiet_ahead[ch]),
        .held_onus_o        (held_onus[ch]),
        .window_plan_valid_o(window_plan_valid[ch]),
        .window_plan_o      (window_plan[ch]),
        .eqd_valid_o        (eqd_valid),
        .eqd_ready_i        (eqd_ready),
        .eqd_o              (eqd_record),
        .eqd_last_o         (eqd_last),
        .map_commit_valid_i (map_commit_valid),
        .map_commit_i       (map_commit),
        .rx_event_valid_i   (rx_event_valid[ch]),
        .rx_event_i         (rx_event[ch]),
        .table_req_i        (table_req),
        .table_rsp_o        (table_rsp[TPORT_RNG+ch]),
        .event_o            (event_bus[EVENT_RNG+ch])
    );

    elw_map #(
        .CHANNEL(ch)
    ) u_map (
        .clk_i               (clk_core_i),
        .rst_ni              (rst_core_n),
        .config_i            (config_active),
        .onu_active_i        (onu_active),
        .profile_active_i    (profile_active),
        .frame_tick_i        (frame_tick),
        .rx_frame_i          (rx_frame),
        .timeline_restart_i  (timeline_restart),
        .timeline_live_i     (timeline_live),
        .build_start_i       (build_start),
        .build_frame_i       (build_frame),
        .build_valid_i       (build_valid),
        .build_ready_o       (build_ready),
        .build_i             (build_entry),
        .build_last_i        (build_last),
        .eqd_valid_i         (eqd_valid),
        .eqd_ready_o         (eqd_ready),
        .eqd_i               (eqd_record),
        .eqd_last_i          (eqd_last),
        .m_grant_tvalid_o    (m_grant_tvalid_o[ch]),
        .m_grant_tready_i    (m_grant_tready_i[ch]),
        .m_grant_tdata_o     (m_grant_tdata_o[ch]),
        .m_grant_tlast_o     (m_grant_tlast_o[ch]),
        .seal_valid_o        (seal_valid[ch]),
        .seal_frame_o        (seal_frame[ch]),
        .booking_request_o   (booking_request[ch]),
        .booking_ref_o       (booking_ref[ch]),
        .booking_response_i  (booking_response[ch]),
        .booking_words_i     (booking_words[ch]),
        .booking_lost_valid_o(booking_lost_valid[ch]),
        .booking_lost_ready_i(booking_lost_ready[ch]),
        .booking_lost_o      (booking_lost[ch]),
        .restart_hold_o      (map_restart_hold[ch]),
        .expect_valid_o      (expect_write_valid),
        .expect_ready_i      (expect_write_ready),
        .expect_o            (expect_write),
        .granted_valid_o     (granted_valid[ch]),
        .granted_ready_i     (granted_ready[ch]),
        .granted_o           (granted[ch]),
        .commit_valid_o      (map_commit_valid),
        .commit_o            (map_commit),
        .refund_valid_o      (refund_valid[NUM_CHANNELS+ch]),
        .refund_ready_i      (refund_ready[NUM_CHANNELS+ch]),
        .refund_o            (refund[NUM_CHANNELS+ch]),
        .event_o             (event_bus[EVENT_MAP+ch])
    );

    // Expected arrivals, core to word
    elw_fifo_async #(
        .WIDTH     ($bits(expect_rec_t)),
        .DEPTH_LOG2($clog2(CROSSING_FIFO_DEPTH))
    ) u_expect_fifo (
        .wr_clk_i  (clk_core_i),
        .wr_rst_ni (rst_core_n),
        .wr_valid_i(expect_write_valid),
        .wr_ready_o(expect_write_ready),
        .wr_data_i (expect_write),
        .rd_clk_i  (clk_word_i),
        .rd_rst_ni (rst_word_n),
        .rd_valid_o(expect_read_valid),
        .rd_ready_i(expect_read_ready),
        .rd_data_o (expect_read)
    );

    // Receiver results, word to core
    elw_fifo_async #(
        .WIDTH     ($bits(rx_event_t)),
        .DEPTH_LOG2($clog2(CROSSING_FIFO_DEPTH))
    ) u_rx_fifo (
        .wr_clk_i  (clk_word_i),
        .wr_rst_ni (rst_word_n),
        .wr_valid_i(rx_write_valid),
        .wr_ready_o(rx_write_ready),
        .wr_data_i (rx_write),
        .rd_clk_i  (clk_core_i),
        .rd_rst_ni (rst_core_n),
        .rd_valid_o(rx_event_valid[ch]),
        .rd_ready_i(1'b1),
        .rd_data_o (rx_event[ch])
    );

    elw_sync_2ff #(
        .WIDTH(1)
    ) u_core_up_sync (
        .clk_i (clk_word_i),
        .rst_ni(rst_word_n),
        .d_i   (rst_core_n),
        .q_o   (core_up)
    );

    elw_brx u_brx (
        .clk_i           (clk_word_i),
        .rst_ni          (rst_word_n),
        .core_up_i       (core_up),
        .word_frame_i    (word_frame_o),
        .word_count_i    (word_count_o),
        .expect_valid_i  (expect_read_valid),
        .expect_ready_o  (expect_read_ready),
        .expect_i        (expect_read),
        .rx_event_valid_o(rx_write_valid),
        .rx_event_ready_i(rx_write_ready),
        .rx_event_o      (rx_write),
        .phy_rx_reset_o  (phy_rx_reset_o[ch]),
        .phy_agc_reset_o (phy_agc_reset_o[ch]),
        .phy_cdr_lock_o  (phy_cdr_lock_o[ch]),
        .phy_delimiter_i (phy_delimiter_i[ch])
    );

  end : g_channel

  // Merge the fixed entry lengths of every channel for the service check
  elw_plc_lengths #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_lengths (
      .fixed_valid_i (channel_fixed_valid),
      .fixed_ready_o (channel_fixed_ready),
      .fixed_queue_i (channel_fixed_queue),
      .fixed_length_i(channel_fixed_length),
      .fixed_done_i  (channel_fixed_done),
      .fixed_valid_o (fixed_valid),
      .fixed_ready_i (fixed_ready),
      .fixed_queue_o (fixed_queue),
      .fixed_length_o(fixed_length),
      .fixed_done_o  (fixed_done)
  );

  // Tie the responders of an absent second channel
  if (NUM_CHANNELS == 1) begin : g_single
    assign table_rsp[TPORT_PLC+1] = '0;
    assign table_rsp[TPORT_RNG+1] = '0;
    assign check_done[CHECK_PLC+1] = 1'b1;
    assign check_status[CHECK_PLC+1] = COMMIT_OK;
  end

  // ---------------------------------------------------------------------------
  // Statistics and events
  // ---------------------------------------------------------------------------

  elw_evt #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .EVENT_SOURCES(EVENT_SOURCES)
  ) u_evt (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_core_n),
      .rx_frame_i        (rx_frame),
      .timeline_restart_i(timeline_restart),
      .granted_valid_i   (granted_valid),
      .granted_ready_o   (granted_ready),
      .granted_i         (granted),
      .used_valid_i      (used_valid),
      .used_ready_o      (used_ready),
      .used_i            (used_bytes),
      .miss_valid_i      (miss_valid),
      .miss_ready_o      (miss_ready),
      .miss_queue_i      (miss_queue),
      .rx_event_valid_i  (rx_event_valid),
      .rx_event_i        (rx_event),
      .event_i           (event_bus),
      .table_req_i       (table_req),
      .table_rsp_o       (table_rsp[TPORT_EVT]),
      .irq_o             (irq_o)
  );

endmodule
