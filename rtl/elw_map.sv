// Map buffers, emitter and replay

module elw_map
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and frame schedule
    /* verilator lint_off UNUSEDSIGNAL */
    // Only MAP_DEADLINE is used from the configuration
    input config_t        config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input onu_entry_t     onu_active_i      [    NUM_ONUS],
    input profile_entry_t profile_active_i  [NUM_PROFILES],
    input logic           frame_tick_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Deadlines count core cycles, so the receiver frame is not needed
    input frame_t         rx_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           timeline_restart_i,
    input logic           timeline_live_i,
    input logic           build_start_i,
    input frame_t         build_frame_i,

    // Placed map from placement
    input  logic       build_valid_i,
    output logic       build_ready_o,
    input  map_entry_t build_i,
    input  logic       build_last_i,

    // EqD update records from equalization
    input  logic     eqd_valid_i,
    output logic     eqd_ready_o,
    input  map_eqd_t eqd_i,
    input  logic     eqd_last_i,

    // Map records to the downstream framer
    output logic        m_grant_tvalid_o,
    input  logic        m_grant_tready_i,
    output logic [63:0] m_grant_tdata_o,
    output logic        m_grant_tlast_o,

    // Booking store
    output logic         seal_valid_o,
    output frame_t       seal_frame_o,
    output logic         booking_request_o,
    output booking_ref_t booking_ref_o,
    input  logic         booking_response_i,
    input  len_t         booking_words_i,
    output logic         booking_lost_valid_o,
    input  logic         booking_lost_ready_i,
    output booking_ref_t booking_lost_o,
    output logic         restart_hold_o,

    // Replay
    output logic        expect_valid_o,
    input  logic        expect_ready_i,
    output expect_rec_t expect_o,
    output logic        granted_valid_o,
    input  logic        granted_ready_i,
    output byte_count_t granted_o,

    // Outcome, refunds and events
    output logic        commit_valid_o,
    output map_commit_t commit_o,
    output logic        refund_valid_o,
    input  logic        refund_ready_i,
    output refund_t     refund_o,
    output event_t      event_o
);

  `include "elw_assert.svh"

  localparam int unsigned ADDR_W = $clog2(MAP_RECORDS);
  localparam int unsigned COUNT_W = $clog2(MAP_RECORDS + 1);
  localparam int unsigned EQD_COUNT_W = $clog2(MAX_EQD_PER_FRAME + 1);
  localparam int unsigned EQD_INDEX_W = $clog2(MAX_EQD_PER_FRAME);

  // Buffer assignment and intake
  logic build_buffer_q;
  logic [1:0] open_pending_q;
  logic [1:0] build_open_q;
  logic [1:0] eqd_open_q;
  logic [1:0] intake_active_q;
  logic [1:0] built_q;
  logic build_target_q;
  logic eqd_target_q;
  logic [1:0] buffer_busy;
  logic build_accept;
  logic eqd_accept;
  logic build_record;
  logic eqd_record;
  logic build_close;
  logic eqd_close;
  logic prev_valid_q;
  word_t prev_start_q;

  // Buffer contents
  logic [COUNT_W-1:0] record_count_q[2];
  logic [COUNT_W-1:0] fixed_count_q[2];
  logic [COUNT_W-1:0] placeholder_count_q[2];
  logic [EQD_COUNT_W-1:0] eqd_count_q[2];
  onu_t eqd_onu_q[2][MAX_EQD_PER_FRAME];
  eqd_t eqd_value_q[2][MAX_EQD_PER_FRAME];

  // Buffer ports
  logic [1:0] ram_request;
  logic [1:0] ram_write;
  logic [ADDR_W-1:0] ram_address[2];
  map_entry_t ram_wdata[2];
  map_entry_t ram_rdata[2];
  logic [1:0] intake_write;
  map_entry_t build_stored;
  logic emit_request;
  logic emit_write;
  logic emit_buffer;
  logic [ADDR_W-1:0] emit_address;
  map_entry_t emit_wdata;
  logic replay_read;
  logic replay_buffer;
  logic [ADDR_W-1:0] replay_address;

  // Emitter to replay
  logic scan_valid;
  logic scan_buffer;
  map_outcome_e scan_mode;
  frame_t scan_frame;
  logic scan_old;
  logic emit_carry;
  logic replay_old_busy;
  logic restart_hold_q;
  logic [1:0] buffer_held;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  assign build_ready_o = build_open_q[build_target_q];
  assign eqd_ready_o = eqd_open_q[eqd_target_q];
  assign build_accept = build_valid_i && build_ready_o;
  assign eqd_accept = eqd_valid_i && eqd_ready_o;
  assign build_record = build_accept && (build_i.grant.rec_type == MAP_GRANT) &&
      (record_count_q[build_target_q] != COUNT_W'(MAP_RECORDS));
  assign eqd_record = eqd_accept && (eqd_i.rec_type == MAP_EQD) &&
      (eqd_count_q[eqd_target_q] != EQD_COUNT_W'(MAX_EQD_PER_FRAME));
  assign build_close = build_accept && build_last_i;
  assign eqd_close = eqd_accept && eqd_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_buffer_q <= 1'b0;
      open_pending_q <= '0;
      build_open_q <= '0;
      eqd_open_q <= '0;
      intake_active_q <= '0;
      built_q <= '0;
      build_target_q <= 1'b0;
      eqd_target_q <= 1'b0;
      prev_valid_q <= 1'b0;
      for (int b = 0; b < 2; b++) begin
        record_count_q[b] <= '0;
        fixed_count_q[b] <= '0;
        placeholder_count_q[b] <= '0;
        eqd_count_q[b] <= '0;
      end
    end else if (timeline_restart_i) begin
      build_buffer_q <= 1'b0;
      open_pending_q <= '0;
      build_open_q <= '0;
      eqd_open_q <= '0;
      intake_active_q <= '0;
      built_q <= '0;
      build_target_q <= 1'b0;
      eqd_target_q <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      // Assign the next buffer to a new build
      if (build_start_i) begin
        open_pending_q[build_buffer_q] <= 1'b1;
        built_q[build_buffer_q] <= 1'b0;
        build_buffer_q <= !build_buffer_q;
      end

      // Open a buffer once its last replay has finished reading it
      for (int b = 0; b < 2; b++) begin
        if (open_pending_q[b] && !buffer_held[b]) begin
          open_pending_q[b] <= 1'b0;
          build_open_q[b] <= 1'b1;
          eqd_open_q[b] <= 1'b1;
          intake_active_q[b] <= 1'b1;
          record_count_q[b] <= '0;
          fixed_count_q[b] <= '0;
          placeholder_count_q[b] <= '0;
          eqd_count_q[b] <= '0;
        end
      end

      // Store grant records
      if (build_record) begin
        record_count_q[build_target_q] <= record_count_q[build_target_q] + 1'b1;
        fixed_count_q[build_target_q] <= fixed_count_q[build_target_q] +
            COUNT_W'(build_i.grant.flags.fixed);
        placeholder_count_q[build_target_q] <= placeholder_count_q[build_target_q] +
            COUNT_W'(build_i.placeholder);
        prev_valid_q <= 1'b1;
      end
      if (build_close) begin
        build_open_q[build_target_q] <= 1'b0;
        build_target_q <= !build_target_q;
        prev_valid_q <= 1'b0;
      end

      // Store EqD records
      if (eqd_record) begin
        eqd_count_q[eqd_target_q] <= eqd_count_q[eqd_target_q] + 1'b1;
      end
      if (eqd_close) begin
        eqd_open_q[eqd_target_q] <= 1'b0;
        eqd_target_q <= !eqd_target_q;
      end

      // Mark a buffer built when both of its streams have ended
      for (int b = 0; b < 2; b++) begin
        if (intake_active_q[b] &&
            !(build_open_q[b] && !(build_close && build_target_q == 1'(b))) &&
            !(eqd_open_q[b] && !(eqd_close && eqd_target_q == 1'(b)))) begin
          intake_active_q[b] <= 1'b0;
          built_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (build_record) begin
      prev_start_q <= build_i.grant.start_word;
    end
    if (eqd_record) begin
      eqd_onu_q[eqd_target_q][eqd_count_q[eqd_target_q][EQD_INDEX_W-1:0]]   <= eqd_i.onu;
      eqd_value_q[eqd_target_q][eqd_count_q[eqd_target_q][EQD_INDEX_W-1:0]] <= eqd_i.eqd;
    end
  end

  // ---------------------------------------------------------------------------
  // Map buffers
  // ---------------------------------------------------------------------------

  // Store a placeholder unbooked until its lookup writes its length, so that a replay asked
  // for at a restart before every lookup is done passes over the placeholders left
  always_comb begin
    build_stored = build_i;
    if (build_i.placeholder) begin
      build_stored.grant.length = '0;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      intake_write[b] = build_record && (build_target_q == 1'(b));
      ram_request[b] = intake_write[b] || (emit_request && emit_buffer == 1'(b)) ||
          (replay_read && replay_buffer == 1'(b));
      ram_write[b] = intake_write[b] || (emit_request && emit_write && emit_buffer == 1'(b));
      if (intake_write[b]) begin
        ram_address[b] = ADDR_W'(record_count_q[b]);
        ram_wdata[b]   = build_stored;
      end else if (emit_request && emit_buffer == 1'(b)) begin
        ram_address[b] = emit_address;
        ram_wdata[b]   = emit_wdata;
      end else begin
        ram_address[b] = replay_address;
        ram_wdata[b]   = emit_wdata;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    elw_ram_1rw #(
        .WIDTH($bits(map_entry_t)),
        .DEPTH(MAP_RECORDS)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_request[b]),
        .write_i(ram_write[b]),
        .addr_i (ram_address[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );

    `ELW_ASSERT(one_port_user, clk_i, rst_ni, $onehot0(
                {
                  intake_write[b],
                  emit_request && emit_buffer == 1'(b),
                  replay_read && replay_buffer == 1'(b)
                }
                ))
    `ELW_ASSERT_F(records_bound, clk_i, rst_ni, record_count_q[b] <= COUNT_W'(MAX_GRANTS))
  end

  // ---------------------------------------------------------------------------
  // Emitter and replay
  // ---------------------------------------------------------------------------

  elw_map_emit #(
      .CHANNEL(CHANNEL)
  ) u_emit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .map_deadline_i     (config_i.map_deadline),
      .frame_tick_i       (frame_tick_i),
      .timeline_restart_i (timeline_restart_i),
      .build_start_i      (build_start_i),
      .build_frame_i      (build_frame_i),
      .build_buffer_i     (build_buffer_q),
      .built_i            (built_q),
      .record_count_i     (record_count_q),
      .fixed_count_i      (fixed_count_q),
      .placeholder_count_i(placeholder_count_q),
      .eqd_count_i        (eqd_count_q),
      .eqd_onu_i          (eqd_onu_q),
      .eqd_value_i        (eqd_value_q),
      .ram_request_o      (emit_request),
      .ram_write_o        (emit_write),
      .ram_buffer_o       (emit_buffer),
      .ram_address_o      (emit_address),
      .ram_wdata_o        (emit_wdata),
      .ram_rdata_i        (ram_rdata[emit_buffer]),
      .m_grant_tvalid_o   (m_grant_tvalid_o),
      .m_grant_tready_i   (m_grant_tready_i),
      .m_grant_tdata_o    (m_grant_tdata_o),
      .m_grant_tlast_o    (m_grant_tlast_o),
      .seal_valid_o       (seal_valid_o),
      .seal_frame_o       (seal_frame_o),
      .booking_request_o  (booking_request_o),
      .booking_ref_o      (booking_ref_o),
      .booking_response_i (booking_response_i),
      .booking_words_i    (booking_words_i),
      .commit_valid_o     (commit_valid_o),
      .commit_o           (commit_o),
      .scan_valid_o       (scan_valid),
      .scan_buffer_o      (scan_buffer),
      .scan_mode_o        (scan_mode),
      .scan_frame_o       (scan_frame),
      .scan_old_o         (scan_old),
      .carry_o            (emit_carry),
      .event_o            (event_o)
  );

  elw_map_replay u_replay (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timeline_restart_i  (timeline_restart_i),
      .timeline_live_i     (timeline_live_i),
      .onu_active_i        (onu_active_i),
      .profile_active_i    (profile_active_i),
      .scan_valid_i        (scan_valid),
      .scan_buffer_i       (scan_buffer),
      .scan_mode_i         (scan_mode),
      .scan_frame_i        (scan_frame),
      .scan_old_i          (scan_old),
      .buffer_busy_o       (buffer_busy),
      .old_busy_o          (replay_old_busy),
      .record_count_i      (record_count_q),
      .eqd_count_i         (eqd_count_q),
      .eqd_onu_i           (eqd_onu_q),
      .ram_read_o          (replay_read),
      .ram_buffer_o        (replay_buffer),
      .ram_address_o       (replay_address),
      .ram_rdata_i         (ram_rdata[replay_buffer]),
      .expect_valid_o      (expect_valid_o),
      .expect_ready_i      (expect_ready_i),
      .expect_o            (expect_o),
      .granted_valid_o     (granted_valid_o),
      .granted_ready_i     (granted_ready_i),
      .granted_o           (granted_o),
      .refund_valid_o      (refund_valid_o),
      .refund_ready_i      (refund_ready_i),
      .refund_o            (refund_o),
      .booking_lost_valid_o(booking_lost_valid_o),
      .booking_lost_ready_i(booking_lost_ready_i),
      .booking_lost_o      (booking_lost_o)
  );

  // Keep a buffer closed while its replay or its carried lookups read it
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      buffer_held[b] = buffer_busy[b] || (emit_carry && (emit_buffer == 1'(b)));
    end
  end

  // Hold the restart sweep of the booking store from a restart until the lookups and lost
  // bookings of the maps settled before it are done. The bookings stay readable until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_hold_q <= 1'b0;
    end else begin
      restart_hold_q <= timeline_restart_i || (restart_hold_q && (emit_carry || replay_old_busy));
    end
  end

  assign restart_hold_o = restart_hold_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ELW_ASSERT_STREAM(build_stream, clk_i, rst_ni, build_valid_i, build_ready_o, {build_i,
                                                                                 build_last_i})
  `ELW_ASSERT_STREAM(eqd_stream, clk_i, rst_ni, eqd_valid_i, eqd_ready_o, {eqd_i, eqd_last_i})

  `ELW_ASSERT(build_ascending, clk_i, rst_ni,
              (build_record && prev_valid_q) |-> (build_i.grant.start_word > prev_start_q))
  `ELW_ASSERT(build_fits, clk_i, rst_ni,
              (build_accept && build_i.grant.rec_type == MAP_GRANT) |-> build_record)
  `ELW_ASSERT(eqd_fits, clk_i, rst_ni, (eqd_accept && eqd_i.rec_type == MAP_EQD) |-> eqd_record)

  // Quiet windows alone use length_high, and none of them may reach a fallback map
  `ELW_ASSERT_F(length_high_window_only, clk_i, rst_ni,
                !(build_record && !build_i.grant.flags.ranging && build_i.grant.length_high != '0))
  `ELW_ASSERT_F(window_not_fixed, clk_i, rst_ni,
                !(build_record && build_i.grant.flags.ranging && build_i.grant.flags.fixed))
  `ELW_ASSERT(
      assign_free_buffer, clk_i, rst_ni,
      build_start_i |-> !(open_pending_q[build_buffer_q] || intake_active_q[build_buffer_q]))

endmodule
