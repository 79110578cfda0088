// Timeline placement

module elw_plc
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and tables
    /* verilator lint_off UNUSEDSIGNAL */
    // Placement and the checks read only the drift margin
    input config_t        config_i,
    input config_t        config_shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input onu_entry_t     onu_active_i    [    NUM_ONUS],
    input onu_entry_t     onu_shadow_i    [    NUM_ONUS],
    input profile_entry_t profile_active_i[NUM_PROFILES],
    input profile_entry_t profile_shadow_i[NUM_PROFILES],

    // Commit
    input  logic           check_start_i,
    input  frame_t         check_frame_i,
    output logic           check_done_o,
    output commit_status_e check_status_o,
    input  logic           commit_accepted_i,
    input  frame_t         commit_frame_i,
    input  logic           commit_swap_i,

    // Fixed entry lengths to the service check
    output logic   fixed_valid_o,
    input  logic   fixed_ready_i,
    output queue_t fixed_queue_o,
    output len_t   fixed_length_o,
    output logic   fixed_done_o,

    // Used entries and frame reserve of the shadow table, for the service check
    output logic [ENTRY_W:0] periodic_used_o,
    output logic [RESERVE_W-1:0] periodic_reserve_o,

    // Frame schedule
    input logic   build_start_i,
    input frame_t build_frame_i,
    input logic   timeline_restart_i,

    // Quiet slices of T - 1, T and T + 1 and blocked ONUs
    input logic                         slices_valid_i,
    input frame_slices_t                slices_prev_i,
    input frame_slices_t                slices_this_i,
    input frame_slices_t                slices_next_i,
    input logic          [NUM_ONUS-1:0] blocked_onus_i,

    // Allocator
    output logic            preload_valid_o,
    input  logic            preload_ready_i,
    output fixed_preload_t  preload_o,
    output logic            budget_valid_o,
    output channel_budget_t budget_o,
    input  logic            sweep_valid_i,
    output logic            sweep_ready_o,
    input  sweep_grant_t    sweep_i,
    output logic            refund_valid_o,
    input  logic            refund_ready_i,
    output refund_t         refund_o,

    // Map buffer
    output logic       build_valid_o,
    input  logic       build_ready_i,
    output map_entry_t build_o,
    output logic       build_last_o,

    // Fronthaul entries after a swap, and committed ones after an acceptance
    output logic      fh_entry_valid_o,
    output logic      fh_commit_valid_o,
    output fh_entry_t fh_entry_o,

    // Host tables, events and counters
    input  table_req_t        table_req_i,
    output table_rsp_t        table_rsp_o,
    output event_t            event_o,
    output logic       [15:0] suspended_count_o
);

  `include "elw_assert.svh"

  localparam int unsigned POS_W = LEN_W + 2;
  localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2;
  localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH);
  localparam int unsigned GAP_DEPTH = PERIODIC_ENTRIES + 3;
  localparam int unsigned GAP_INDEX_W = $clog2(GAP_DEPTH);
  localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS);
  localparam int unsigned TOTAL_W = LEN_W + 1;
  localparam int unsigned REFUND_DEPTH = 4;

  typedef struct packed {
    map_entry_t record;
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] stop;
    logic appended;
    logic [SWEEP_INDEX_W-1:0] first;
    logic [GRANT_COUNT_W-1:0] count;
  } list_word_t;

  typedef struct packed {
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] length;
  } gap_word_t;

  // Build steps
  logic reserving;
  logic placing;
  rframe_t event_frame;
  logic abort;
  logic sweep_start;
  logic append_start;
  logic place_start;

  // Costs of the build
  logic [POS_W-1:0] margin;
  logic [POS_W-1:0] pre[NUM_PROFILES];
  logic [POS_W-1:0] ovh[NUM_PROFILES];
  logic [POS_W-1:0] ovh_max;

  // Plan of the build
  logic slices_ready;
  frame_slices_t slices_prev;
  frame_slices_t slices_this;
  frame_slices_t slices_next;

  // Carried tail and the head of a commit's first frame
  logic [POS_W-1:0] build_tail;
  logic head_shadow;

  // Periodic table
  logic table_ready;
  logic shadow_busy;
  logic walk_valid;
  logic walk_build;
  entry_index_t walk_index;
  periodic_entry_t walk_entry;
  logic active_req;
  entry_index_t active_addr;
  periodic_entry_t active_rdata;
  logic check_active;
  logic check_req;
  entry_index_t check_addr;
  logic check_grant;
  periodic_entry_t shadow_rdata;

  // Reserved list
  logic reserve_done;
  logic [POS_W-1:0] limit;
  logic [POS_W-1:0] head_end;
  logic [RL_INDEX_W-1:0] item_count;
  logic [GRANT_COUNT_W-1:0] reserved_records;
  logic reserved_overlap;
  logic reserve_write;
  logic [RL_INDEX_W-1:0] reserve_write_addr;
  map_entry_t reserve_record;
  logic [POS_W-1:0] reserve_start;
  logic [POS_W-1:0] reserve_end;
  logic drop_valid;
  logic suspend_valid;
  queue_t event_queue;

  // Sweep
  logic sweep_done;
  logic store;
  logic [SWEEP_INDEX_W-1:0] store_addr;
  sweep_grant_t store_data;
  logic onu_read;
  onu_t onu_addr;
  logic [TOTAL_W-1:0] onu_total;
  logic [SWEEP_INDEX_W-1:0] onu_first;
  logic [GRANT_COUNT_W-1:0] onu_count;
  logic [NUM_ONUS-1:0] present;
  logic [GRANT_COUNT_W-1:0] record_total;
  logic overflow_valid;
  logic overflow_ready;
  refund_t overflow_refund;

  // Appends
  logic appends_done;
  logic append_read;
  logic [RL_INDEX_W-1:0] append_read_addr;
  logic append_write;
  logic [RL_INDEX_W-1:0] append_write_addr;
  list_word_t append_word;
  logic [NUM_ONUS-1:0] appended;
  logic gap_write;
  logic [GAP_INDEX_W-1:0] gap_write_addr;
  gap_word_t gap_write_word;
  logic [GAP_INDEX_W-1:0] gap_count;
  logic [GRANT_COUNT_W-1:0] placed_records;

  // Cursor and merge
  logic cursor_done;
  logic cursor_sweep_read;
  logic [SWEEP_INDEX_W-1:0] cursor_sweep_addr;
  sweep_grant_t cursor_sweep_rdata;
  logic cursor_gap_read;
  logic [GAP_INDEX_W-1:0] cursor_gap_addr;
  gap_word_t cursor_gap_word;
  logic dynamic_valid;
  logic dynamic_ready;
  map_grant_t dynamic_record;
  logic cursor_refund_valid;
  logic cursor_refund_ready;
  refund_t cursor_refund;
  logic merge_done;
  logic merge_read;
  logic [RL_INDEX_W-1:0] merge_read_addr;
  logic merge_sweep_read;
  logic [SWEEP_INDEX_W-1:0] merge_sweep_addr;
  sweep_grant_t merge_sweep_rdata;
  logic [POS_W-1:0] merge_tail_end;

  // Reserved list storage
  logic list_write;
  logic [RL_INDEX_W-1:0] list_write_addr;
  list_word_t list_write_word;
  logic list_read;
  logic [RL_INDEX_W-1:0] list_read_addr;
  list_word_t list_read_word;

  // Refunds and events
  logic refund_push;
  logic refund_push_ready;
  refund_t refund_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The refund queue drains freely, its level is of no interest
  logic [$clog2(REFUND_DEPTH+1)-1:0] refund_level;
  /* verilator lint_on UNUSEDSIGNAL */
  event_t event_q;
  logic [15:0] suspended_count_q;

  assign abort = build_start_i || timeline_restart_i;

  // Build steps, costs and carried tail
  elw_plc_steps u_steps (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .drift_margin_i    (config_i.drift_margin),
      .profile_active_i  (profile_active_i),
      .margin_o          (margin),
      .pre_o             (pre),
      .ovh_o             (ovh),
      .ovh_max_o         (ovh_max),
      .build_start_i     (build_start_i),
      .build_frame_i     (build_frame_i),
      .timeline_restart_i(timeline_restart_i),
      .slices_valid_i    (slices_valid_i),
      .slices_prev_i     (slices_prev_i),
      .slices_this_i     (slices_this_i),
      .slices_next_i     (slices_next_i),
      .slices_ready_o    (slices_ready),
      .slices_prev_o     (slices_prev),
      .slices_this_o     (slices_this),
      .slices_next_o     (slices_next),
      .reserve_done_i    (reserve_done),
      .sweep_done_i      (sweep_done),
      .appends_done_i    (appends_done),
      .merge_done_i      (merge_done),
      .sweep_start_o     (sweep_start),
      .append_start_o    (append_start),
      .place_start_o     (place_start),
      .reserving_o       (reserving),
      .placing_o         (placing),
      .event_frame_o     (event_frame),
      .merge_tail_end_i  (merge_tail_end),
      .build_tail_o      (build_tail)
  );

  // Take the head of E from the new tables when building E - 1
  assign head_shadow = commit_accepted_i && (build_frame_i + 1'b1 == commit_frame_i);

  // Periodic table and its checks
  elw_plc_table #(
      .CHANNEL(CHANNEL)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_accepted_i(commit_accepted_i),
      .commit_swap_i    (commit_swap_i),
      .onu_active_i     (onu_active_i),
      .profile_active_i (profile_active_i),
      .onu_shadow_i     (onu_shadow_i),
      .profile_shadow_i (profile_shadow_i),
      .walk_build_i     (build_start_i),
      .walk_shadow_i    (head_shadow),
      .ready_o          (table_ready),
      .shadow_busy_o    (shadow_busy),
      .walk_valid_o     (walk_valid),
      .walk_build_o     (walk_build),
      .walk_index_o     (walk_index),
      .walk_entry_o     (walk_entry),
      .active_req_i     (active_req),
      .active_addr_i    (active_addr),
      .active_rdata_o   (active_rdata),
      .check_active_i   (check_active),
      .check_req_i      (check_req),
      .check_addr_i     (check_addr),
      .check_grant_o    (check_grant),
      .shadow_rdata_o   (shadow_rdata),
      .table_req_i      (table_req_i),
      .table_rsp_o      (table_rsp_o),
      .fh_entry_valid_o (fh_entry_valid_o),
      .fh_commit_valid_o(fh_commit_valid_o),
      .fh_entry_o       (fh_entry_o)
  );

  elw_plc_check u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .check_start_i   (check_start_i),
      .check_done_o    (check_done_o),
      .check_status_o  (check_status_o),
      .check_active_o  (check_active),
      .config_shadow_i (config_shadow_i),
      .onu_shadow_i    (onu_shadow_i),
      .profile_shadow_i(profile_shadow_i),
      .onu_active_i    (onu_active_i),
      .profile_active_i(profile_active_i),
      .check_frame_i   (check_frame_i),
      .read_req_o      (check_req),
      .read_addr_o     (check_addr),
      .read_grant_i    (check_grant),
      .read_data_i     (shadow_rdata),
      .active_data_i   (active_rdata),
      .fixed_valid_o   (fixed_valid_o),
      .fixed_ready_i   (fixed_ready_i),
      .fixed_queue_o   (fixed_queue_o),
      .fixed_length_o  (fixed_length_o),
      .fixed_done_o    (fixed_done_o),
      .used_count_o    (periodic_used_o),
      .reserve_o       (periodic_reserve_o)
  );

  // Reserved list, gaps and budget
  elw_plc_reserve #(
      .CHANNEL(CHANNEL)
  ) u_reserve (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (build_start_i),
      .abort_i         (abort),
      .phase_i         (build_frame_i[PHASE_W-1:0]),
      .head_shadow_i   (head_shadow),
      .margin_i        (margin),
      .pre_i           (pre),
      .ovh_max_i       (ovh_max),
      .onu_active_i    (onu_active_i),
      .blocked_onus_i  (blocked_onus_i),
      .onu_shadow_i    (onu_shadow_i),
      .profile_shadow_i(profile_shadow_i),
      .slices_ready_i  (slices_ready),
      .slices_prev_i   (slices_prev),
      .slices_this_i   (slices_this),
      .slices_next_i   (slices_next),
      .tail_length_i   (build_tail),
      .walk_valid_i    (walk_valid),
      .walk_build_i    (walk_build),
      .walk_index_i    (walk_index),
      .walk_entry_i    (walk_entry),
      .active_req_o    (active_req),
      .active_addr_o   (active_addr),
      .active_rdata_i  (active_rdata),
      .rl_write_o      (reserve_write),
      .rl_write_addr_o (reserve_write_addr),
      .rl_record_o     (reserve_record),
      .rl_start_o      (reserve_start),
      .rl_end_o        (reserve_end),
      .preload_valid_o (preload_valid_o),
      .preload_ready_i (preload_ready_i),
      .preload_o       (preload_o),
      .budget_valid_o  (budget_valid_o),
      .budget_o        (budget_o),
      .drop_valid_o    (drop_valid),
      .suspend_valid_o (suspend_valid),
      .event_queue_o   (event_queue),
      .done_o          (reserve_done),
      .limit_o         (limit),
      .head_end_o      (head_end),
      .item_count_o    (item_count),
      .record_count_o  (reserved_records),
      .overlap_o       (reserved_overlap)
  );

  // Sweep buffer and ONU totals
  elw_plc_sweep #(
      .CHANNEL(CHANNEL)
  ) u_sweep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (sweep_start),
      .abort_i       (abort),
      .sweep_valid_i (sweep_valid_i),
      .sweep_ready_o (sweep_ready_o),
      .sweep_i       (sweep_i),
      .store_o       (store),
      .store_addr_o  (store_addr),
      .store_data_o  (store_data),
      .onu_read_i    (onu_read),
      .onu_addr_i    (onu_addr),
      .onu_total_o   (onu_total),
      .onu_first_o   (onu_first),
      .onu_count_o   (onu_count),
      .present_o     (present),
      .refund_valid_o(overflow_valid),
      .refund_ready_i(overflow_ready),
      .refund_o      (overflow_refund),
      .record_count_o(record_total),
      .done_o        (sweep_done)
  );

  // Keep one copy of the sweep for the cursor and one for the appended records
  elw_ram_1r1w #(
      .WIDTH($bits(sweep_grant_t)),
      .DEPTH(MAX_GRANTS)
  ) u_cursor_sweep_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (cursor_sweep_read),
      .raddr_i(cursor_sweep_addr),
      .rdata_o(cursor_sweep_rdata),
      .write_i(store),
      .waddr_i(store_addr),
      .wdata_i(store_data)
  );

  elw_ram_1r1w #(
      .WIDTH($bits(sweep_grant_t)),
      .DEPTH(MAX_GRANTS)
  ) u_merge_sweep_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (merge_sweep_read),
      .raddr_i(merge_sweep_addr),
      .rdata_o(merge_sweep_rdata),
      .write_i(store),
      .waddr_i(store_addr),
      .wdata_i(store_data)
  );

  // Reserved list, written by the builder and the appends, read by the appends and the merge
  assign list_write = reserve_write || append_write;
  assign list_write_addr = reserve_write ? reserve_write_addr : append_write_addr;
  assign list_write_word = reserve_write ?
      '{
          record: reserve_record,
          start: reserve_start,
          stop: reserve_end,
          appended: 1'b0,
          first: '0,
          count: '0
      }
      : append_word;
  assign list_read = append_read || merge_read;
  assign list_read_addr = append_read ? append_read_addr : merge_read_addr;

  elw_ram_1r1w #(
      .WIDTH($bits(list_word_t)),
      .DEPTH(RL_DEPTH)
  ) u_list_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (list_read),
      .raddr_i(list_read_addr),
      .rdata_o(list_read_word),
      .write_i(list_write),
      .waddr_i(list_write_addr),
      .wdata_i(list_write_word)
  );

  // Appends pass
  elw_plc_appends u_appends (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (append_start),
      .abort_i        (abort),
      .item_count_i   (item_count),
      .limit_i        (limit),
      .ovh_max_i      (ovh_max),
      .record_base_i  (reserved_records),
      .rl_read_o      (append_read),
      .rl_read_addr_o (append_read_addr),
      .rl_record_i    (list_read_word.record),
      .rl_start_i     (list_read_word.start),
      .rl_end_i       (list_read_word.stop),
      .rl_write_o     (append_write),
      .rl_write_addr_o(append_write_addr),
      .rl_record_o    (append_word.record),
      .rl_start_o     (append_word.start),
      .rl_end_o       (append_word.stop),
      .rl_appended_o  (append_word.appended),
      .rl_first_o     (append_word.first),
      .rl_count_o     (append_word.count),
      .onu_read_o     (onu_read),
      .onu_addr_o     (onu_addr),
      .onu_total_i    (onu_total),
      .onu_first_i    (onu_first),
      .onu_count_i    (onu_count),
      .present_i      (present),
      .appended_o     (appended),
      .gap_write_o    (gap_write),
      .gap_addr_o     (gap_write_addr),
      .gap_start_o    (gap_write_word.start),
      .gap_length_o   (gap_write_word.length),
      .gap_count_o    (gap_count),
      .record_count_o (placed_records),
      .done_o         (appends_done)
  );

  elw_ram_1r1w #(
      .WIDTH($bits(gap_word_t)),
      .DEPTH(GAP_DEPTH)
  ) u_gap_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (cursor_gap_read),
      .raddr_i(cursor_gap_addr),
      .rdata_o(cursor_gap_word),
      .write_i(gap_write),
      .waddr_i(gap_write_addr),
      .wdata_i(gap_write_word)
  );

  // Gap filling
  elw_plc_cursor u_cursor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (place_start),
      .abort_i       (abort),
      .record_total_i(record_total),
      .gap_count_i   (gap_count),
      .record_base_i (placed_records),
      .margin_i      (margin),
      .pre_i         (pre),
      .ovh_i         (ovh),
      .onu_active_i  (onu_active_i),
      .appended_i    (appended),
      .sweep_read_o  (cursor_sweep_read),
      .sweep_addr_o  (cursor_sweep_addr),
      .sweep_rdata_i (cursor_sweep_rdata),
      .gap_read_o    (cursor_gap_read),
      .gap_addr_o    (cursor_gap_addr),
      .gap_start_i   (cursor_gap_word.start),
      .gap_length_i  (cursor_gap_word.length),
      .out_valid_o   (dynamic_valid),
      .out_ready_i   (dynamic_ready),
      .out_o         (dynamic_record),
      .refund_valid_o(cursor_refund_valid),
      .refund_ready_i(cursor_refund_ready),
      .refund_o      (cursor_refund),
      .done_o        (cursor_done)
  );

  // Merge into the map buffer
  elw_plc_merge u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (place_start),
      .abort_i       (abort),
      .item_count_i  (item_count),
      .margin_i      (margin),
      .pre_i         (pre),
      .limit_i       (limit),
      .slices_i      (slices_this),
      .head_end_i    (head_end),
      .overlap_i     (reserved_overlap),
      .rl_read_o     (merge_read),
      .rl_read_addr_o(merge_read_addr),
      .rl_record_i   (list_read_word.record),
      .rl_appended_i (list_read_word.appended),
      .rl_first_i    (list_read_word.first),
      .rl_count_i    (list_read_word.count),
      .sweep_read_o  (merge_sweep_read),
      .sweep_addr_o  (merge_sweep_addr),
      .sweep_rdata_i (merge_sweep_rdata),
      .dyn_valid_i   (dynamic_valid),
      .dyn_ready_o   (dynamic_ready),
      .dyn_i         (dynamic_record),
      .dyn_done_i    (cursor_done),
      .build_valid_o (build_valid_o),
      .build_ready_i (build_ready_i),
      .build_o       (build_o),
      .build_last_o  (build_last_o),
      .done_o        (merge_done),
      .tail_end_o    (merge_tail_end)
  );

  // Queue refunds, records past the sweep buffer first
  assign refund_push = overflow_valid || cursor_refund_valid;
  assign refund_push_data = overflow_valid ? overflow_refund : cursor_refund;
  assign overflow_ready = refund_push_ready;
  assign cursor_refund_ready = refund_push_ready && !overflow_valid;

  elw_fifo_sync #(
      .WIDTH($bits(refund_t)),
      .DEPTH(REFUND_DEPTH)
  ) u_refund_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(refund_push),
      .wr_ready_o(refund_push_ready),
      .wr_data_i (refund_push_data),
      .rd_valid_o(refund_valid_o),
      .rd_ready_i(refund_ready_i),
      .rd_data_o (refund_o),
      .level_o   (refund_level)
  );

  // Raise events, a refund when it is queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (drop_valid) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_FIXED_DROPPED;
        event_q.id <= EVENT_ID_W'(event_queue);
        event_q.frame <= event_frame;
      end else if (suspend_valid) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_ITEM_SUSPENDED;
        event_q.id <= EVENT_ID_W'(event_queue);
        event_q.frame <= event_frame;
        event_q.data <= EVENT_DATA_W'(CHANNEL);
      end else if (refund_push && refund_push_ready) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_GRANT_REFUNDED;
        event_q.id <= EVENT_ID_W'(refund_push_data.queue);
        event_q.frame <= event_frame;
      end
    end
  end

  assign event_o = event_q;

  // Count suspended occurrences, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspended_count_q <= '0;
    end else if (suspend_valid && (suspended_count_q != '1)) begin
      suspended_count_q <= suspended_count_q + 1'b1;
    end
  end

  assign suspended_count_o = suspended_count_q;

  // Placement checks. Drops and suspensions come from the reserved list and refunds after the
  // sweep, so no two of them meet in one cycle.
  `ELW_ASSERT_F(events_apart, clk_i, rst_ni, !((drop_valid || suspend_valid) && refund_push))
  `ELW_ASSERT_F(drop_or_suspend, clk_i, rst_ni, !(drop_valid && suspend_valid))
  `ELW_ASSERT_F(build_after_clear, clk_i, rst_ni, table_ready || !placing)
  `ELW_ASSERT_F(list_ports_apart, clk_i, rst_ni, !(reserve_write && append_write))
  `ELW_ASSERT_F(list_reads_apart, clk_i, rst_ni, !(append_read && merge_read))
  `ELW_ASSERT_F(preload_in_reserve, clk_i, rst_ni, !preload_valid_o || reserving)
  `ELW_ASSERT(check_waits_for_copy, clk_i, rst_ni, shadow_busy |-> !check_grant)
  `ELW_ASSERT_STREAM(refund_held, clk_i, rst_ni, refund_valid_o, refund_ready_i, refund_o)
  `ELW_ASSERT_KNOWN(build_valid_known, clk_i, rst_ni, build_valid_o)
  `ELW_ASSERT_KNOWN(event_known, clk_i, rst_ni, event_o.valid)

endmodule
