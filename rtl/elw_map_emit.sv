// Map emitter

module elw_map_emit
  import elw_pkg::*;
#(
    parameter  int unsigned CHANNEL     = 0,
    localparam int unsigned ADDR_W      = $clog2(MAP_RECORDS),
    localparam int unsigned COUNT_W     = $clog2(MAP_RECORDS + 1),
    localparam int unsigned EQD_COUNT_W = $clog2(MAX_EQD_PER_FRAME + 1),
    localparam int unsigned EQD_INDEX_W = $clog2(MAX_EQD_PER_FRAME)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame schedule
    input logic   [DEADLINE_W-1:0] map_deadline_i,
    input logic                    frame_tick_i,
    input logic                    timeline_restart_i,
    input logic                    build_start_i,
    input frame_t                  build_frame_i,
    input logic                    build_buffer_i,

    // Buffer contents
    input logic [            1:0] built_i,
    input logic [    COUNT_W-1:0] record_count_i     [2],
    input logic [    COUNT_W-1:0] fixed_count_i      [2],
    input logic [    COUNT_W-1:0] placeholder_count_i[2],
    input logic [EQD_COUNT_W-1:0] eqd_count_i        [2],
    input onu_t                   eqd_onu_i          [2][MAX_EQD_PER_FRAME],
    input eqd_t                   eqd_value_i        [2][MAX_EQD_PER_FRAME],

    // Buffer port
    output logic                    ram_request_o,
    output logic                    ram_write_o,
    output logic                    ram_buffer_o,
    output logic       [ADDR_W-1:0] ram_address_o,
    output map_entry_t              ram_wdata_o,
    input  map_entry_t              ram_rdata_i,

    // Framer stream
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

    // Outcome
    output logic         commit_valid_o,
    output map_commit_t  commit_o,
    output logic         scan_valid_o,
    output logic         scan_buffer_o,
    output map_outcome_e scan_mode_o,
    output frame_t       scan_frame_o,
    output logic         scan_old_o,
    output logic         carry_o,
    output event_t       event_o
);

  `include "elw_assert.svh"

  typedef enum logic [3:0] {
    EMIT_IDLE,
    EMIT_SEAL,
    EMIT_READ,
    EMIT_CHECK,
    EMIT_BOOK,
    EMIT_DECIDE,
    EMIT_HEADER,
    EMIT_EQD,
    EMIT_GRANTS,
    EMIT_LAST,
    EMIT_FINISH
  } emit_state_e;

  // Frame status from the tracker
  logic [1:0] normal;
  logic [1:0] fallback;
  logic [1:0] lost;
  logic [1:0] done;
  logic [1:0] committed;
  logic [1:0] aged;
  frame_t frame[2];
  logic live_buffer;
  logic lost_now;
  logic overrun;
  logic [1:0] assigned_q;
  logic [1:0] assigned_d;
  logic emit_normal;
  logic emit_fallback;
  logic emit_lost;
  logic emit_done;
  logic emit_committed;

  // Emitter sequence
  emit_state_e state_q;
  emit_state_e state_d;
  logic emit_buffer_q;
  logic emit_buffer_d;
  map_kind_e kind_q;
  map_kind_e kind_d;
  logic [COUNT_W-1:0] index_q;
  logic [COUNT_W-1:0] index_d;
  logic [COUNT_W-1:0] resolved_q;
  logic [COUNT_W-1:0] resolved_d;
  logic [COUNT_W-1:0] unbooked_q;
  logic [COUNT_W-1:0] unbooked_d;
  map_entry_t held_entry_q;
  logic [COUNT_W-1:0] remaining_q;
  logic [COUNT_W-1:0] remaining_d;
  logic [EQD_COUNT_W-1:0] eqd_index_q;
  logic [EQD_COUNT_W-1:0] eqd_index_d;
  logic [10:0] count_q;
  logic [10:0] count_d;
  logic booking_pending_q;
  logic booking_stale_q;
  logic booking_issue;

  // Lookups left for a fallback and finished before the replay
  logic leave;
  logic abandon;
  logic deferred_q;
  logic deferred_d;
  logic resume_q;
  logic resume_d;
  map_outcome_e owed_mode_q;
  map_outcome_e owed_mode_d;
  logic settle;
  map_outcome_e settle_mode;

  // Lookups of a settled map carried across a timeline restart
  logic carry_now;
  logic carry_q;
  logic carry_d;

  // Port register
  logic port_free;
  logic commit_beat;
  logic out_fallback;
  logic abort_owed;

  // Beat selection
  logic load_header;
  logic load_eqd;
  logic load_grant;
  logic record_last;
  logic interrupt;
  logic in_map;
  logic wanted;
  logic [ADDR_W-1:0] ram_address;
  logic ram_request;
  logic ram_write;
  logic seal_now;
  logic scan_now;
  map_outcome_e scan_mode;
  logic reader_start;
  logic reader_flush;
  logic reader_busy;
  logic reader_read;
  logic [ADDR_W-1:0] reader_address;
  logic reader_valid;
  logic reader_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The entry index is needed only while resolving placeholders
  map_entry_t reader_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic reader_last;
  logic reader_keep;
  frame_t emit_frame;
  frame_t carry_frame_q;

  // Keep the frame of carried lookups, since a build of the new timeline rewrites the status
  assign emit_frame = carry_q ? carry_frame_q : frame[emit_buffer_q];

  // Copy the contents of the buffer to emit when its emission starts. A built
  // buffer does not change until it is emitted, and the copies keep the
  // buffer select off the paths that end at the buffer port.
  logic emit_start;
  logic [COUNT_W-1:0] record_count_q;
  logic [COUNT_W-1:0] fixed_count_q;
  logic [COUNT_W-1:0] placeholder_count_q;
  logic [EQD_COUNT_W-1:0] eqd_count_q;
  onu_t eqd_onu_q[MAX_EQD_PER_FRAME];
  eqd_t eqd_value_q[MAX_EQD_PER_FRAME];

  assign emit_start = (state_q == EMIT_IDLE) && assigned_q[emit_buffer_q] && built_i[emit_buffer_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q <= '0;
      fixed_count_q <= '0;
      placeholder_count_q <= '0;
      eqd_count_q <= '0;
    end else if (emit_start) begin
      record_count_q <= record_count_i[emit_buffer_q];
      fixed_count_q <= fixed_count_i[emit_buffer_q];
      placeholder_count_q <= placeholder_count_i[emit_buffer_q];
      eqd_count_q <= eqd_count_i[emit_buffer_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_start) begin
      eqd_onu_q   <= eqd_onu_i[emit_buffer_q];
      eqd_value_q <= eqd_value_i[emit_buffer_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame status
  // ---------------------------------------------------------------------------

  elw_map_track u_track (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .map_deadline_i    (map_deadline_i),
      .frame_tick_i      (frame_tick_i),
      .timeline_restart_i(timeline_restart_i),
      .build_start_i     (build_start_i),
      .build_frame_i     (build_frame_i),
      .build_buffer_i    (build_buffer_i),
      .built_i           (built_i),
      .commit_beat_i     (commit_beat),
      .commit_buffer_i   (emit_buffer_q),
      .normal_o          (normal),
      .fallback_o        (fallback),
      .lost_o            (lost),
      .done_o            (done),
      .committed_o       (committed),
      .aged_o            (aged),
      .frame_o           (frame),
      .live_buffer_o     (live_buffer),
      .lost_now_o        (lost_now),
      .overrun_o         (overrun)
  );

  // Fold this cycle's commit in last, because it depends on the framer's ready
  assign emit_committed = committed[emit_buffer_q];
  assign emit_normal = normal[emit_buffer_q] && !emit_committed;
  assign emit_fallback = fallback[emit_buffer_q] && !emit_committed;
  assign emit_lost = lost[emit_buffer_q] && !emit_committed;
  assign emit_done = done[emit_buffer_q] || emit_committed;

  // ---------------------------------------------------------------------------
  // Emitter sequence
  // ---------------------------------------------------------------------------

  assign in_map = (state_q == EMIT_HEADER) || (state_q == EMIT_EQD) ||
      (state_q == EMIT_GRANTS) || (state_q == EMIT_LAST);
  assign wanted = (kind_q == MAP_NORMAL) ? normal[emit_buffer_q] : fallback[emit_buffer_q];
  assign interrupt = in_map && !wanted && !done[emit_buffer_q] && !emit_committed;

  // Keep every unbooked placeholder out of a normal map and every record
  // without the fixed flag out of a fallback
  assign reader_keep = (kind_q == MAP_NORMAL) ?
      !(reader_entry.placeholder && (reader_entry.grant.length == '0)) :
      reader_entry.grant.flags.fixed;

  assign record_last = (remaining_q == COUNT_W'(1));

  // Leave the lookups once the frame no longer wants a normal map, so that a fallback needs no
  // lookup before its header. The lookups left over run once the outcome is settled. The frame
  // status chooses only the next state and never the buffer read, because the timeline restart
  // clears it late in the cycle and the read address reaches every buffer macro.
  assign leave = !resume_q && (fallback[emit_buffer_q] || lost[emit_buffer_q]);

  // Carry on the lookups that a settled map still owes, including a fallback whose last beat the
  // framer takes in the restart cycle
  assign carry_now = resume_q || (commit_beat && deferred_q);

  always_comb begin
    state_d = state_q;
    emit_buffer_d = emit_buffer_q;
    kind_d = kind_q;
    index_d = index_q;
    resolved_d = resolved_q;
    unbooked_d = unbooked_q;
    remaining_d = remaining_q;
    eqd_index_d = eqd_index_q;
    count_d = count_q;
    assigned_d = assigned_q;
    deferred_d = deferred_q;
    resume_d = resume_q;
    owed_mode_d = owed_mode_q;
    carry_d = carry_q;
    abandon = 1'b0;
    settle = 1'b0;
    settle_mode = COMMIT_LOST;
    load_header = 1'b0;
    load_eqd = 1'b0;
    load_grant = 1'b0;
    ram_request = 1'b0;
    ram_write = 1'b0;
    ram_address = index_q[ADDR_W-1:0];
    booking_issue = 1'b0;
    seal_now = 1'b0;
    scan_now = 1'b0;
    scan_mode = COMMIT_LOST;
    reader_start = 1'b0;
    reader_flush = 1'b0;
    reader_ready = 1'b0;

    if (build_start_i) begin
      assigned_d[build_buffer_i] = 1'b1;
    end

    unique case (state_q)
      EMIT_IDLE: begin
        if (emit_start) begin
          state_d = EMIT_SEAL;
        end
      end

      // Seal, then resolve the placeholders in place
      EMIT_SEAL: begin
        seal_now = 1'b1;
        index_d = '0;
        resolved_d = '0;
        unbooked_d = '0;
        deferred_d = 1'b0;
        resume_d = 1'b0;
        state_d = (placeholder_count_q == '0) ? EMIT_DECIDE : EMIT_READ;
      end

      // Read even when leaving, since a resumed lookup reads its entry again
      EMIT_READ: begin
        ram_request = 1'b1;
        if (leave) begin
          deferred_d = 1'b1;
          state_d = EMIT_DECIDE;
        end else begin
          state_d = EMIT_CHECK;
        end
      end

      // Read data holds until the next read, so a wait here keeps the entry. The read ahead goes
      // out before the leave decision, and a resumed lookup starts again with its own read.
      EMIT_CHECK: begin
        if (!ram_rdata_i.placeholder && (index_q + 1'b1 < record_count_q)) begin
          ram_request = 1'b1;
          ram_address = ADDR_W'(index_q + 1'b1);
        end

        if (leave) begin
          deferred_d = 1'b1;
          state_d = EMIT_DECIDE;
        end else if (ram_rdata_i.placeholder) begin
          if (!booking_pending_q) begin
            booking_issue = 1'b1;
            state_d = EMIT_BOOK;
          end
        end else if (index_q + 1'b1 < record_count_q) begin
          index_d = index_q + 1'b1;
        end else begin
          state_d = EMIT_DECIDE;
        end
      end

      EMIT_BOOK: begin
        if (booking_response_i && !booking_stale_q) begin
          ram_request = 1'b1;
          ram_write   = 1'b1;
          resolved_d  = resolved_q + 1'b1;
          unbooked_d  = unbooked_q + COUNT_W'(booking_words_i == '0);
          if ((resolved_q + 1'b1 == placeholder_count_q) ||
              (index_q + 1'b1 >= record_count_q)) begin
            state_d = EMIT_DECIDE;
          end else begin
            index_d = index_q + 1'b1;
            state_d = EMIT_READ;
          end
        end else if (leave) begin
          abandon = 1'b1;
          deferred_d = 1'b1;
          state_d = EMIT_DECIDE;
        end
      end

      // Choose the map that the frame still wants, or replay once the last lookup is done
      EMIT_DECIDE: begin
        if (resume_q) begin
          resume_d  = 1'b0;
          scan_now  = 1'b1;
          scan_mode = owed_mode_q;
          state_d   = EMIT_FINISH;
        end else if (emit_normal) begin
          kind_d  = MAP_NORMAL;
          count_d = 11'(eqd_count_q) + 11'(record_count_q) - 11'(unbooked_q);
          state_d = EMIT_HEADER;
        end else if (emit_fallback) begin
          kind_d  = MAP_FALLBACK;
          count_d = 11'(eqd_count_q) + 11'(fixed_count_q);
          state_d = EMIT_HEADER;
        end else if (emit_lost) begin
          settle = 1'b1;
          settle_mode = COMMIT_LOST;
          state_d = EMIT_FINISH;
        end else begin
          state_d = EMIT_FINISH;
        end
      end

      EMIT_HEADER: begin
        if (!interrupt && !abort_owed && port_free) begin
          load_header = 1'b1;
          remaining_d = COUNT_W'(count_q);
          eqd_index_d = '0;
          if (count_q != 11'(eqd_count_q)) begin
            reader_start = 1'b1;
          end
          if (count_q == '0) begin
            state_d = EMIT_LAST;
          end else if (eqd_count_q != '0) begin
            state_d = EMIT_EQD;
          end else begin
            state_d = EMIT_GRANTS;
          end
        end
      end

      EMIT_EQD: begin
        if (!interrupt && port_free) begin
          load_eqd = 1'b1;
          remaining_d = remaining_q - 1'b1;
          eqd_index_d = eqd_index_q + 1'b1;
          if (record_last) begin
            reader_flush = 1'b1;
            state_d = EMIT_LAST;
          end else if (eqd_index_q + 1'b1 == eqd_count_q) begin
            state_d = EMIT_GRANTS;
          end
        end
      end

      EMIT_GRANTS: begin
        if (!interrupt && reader_valid) begin
          if (!reader_keep) begin
            reader_ready = 1'b1;
          end else if (port_free) begin
            load_grant   = 1'b1;
            reader_ready = 1'b1;
            remaining_d  = remaining_q - 1'b1;
            if (record_last) begin
              reader_flush = 1'b1;
              state_d = EMIT_LAST;
            end
          end
        end
      end

      EMIT_LAST: begin
        if (emit_done) begin
          settle = 1'b1;
          settle_mode = (kind_q == MAP_NORMAL) ? COMMIT_NORMAL : COMMIT_FALLBACK;
          state_d = EMIT_FINISH;
        end
      end

      // Start the new timeline at buffer 0 after carried lookups
      EMIT_FINISH: begin
        if (carry_q) begin
          carry_d = 1'b0;
          emit_buffer_d = 1'b0;
        end else begin
          assigned_d[emit_buffer_q] = 1'b0;
          emit_buffer_d = !emit_buffer_q;
        end
        state_d = EMIT_IDLE;
      end

      default: begin
        state_d = EMIT_IDLE;
      end
    endcase

    // Leave the map on a deadline or a lost frame
    if (interrupt) begin
      reader_flush = 1'b1;
      if (emit_fallback) begin
        kind_d  = MAP_FALLBACK;
        count_d = 11'(eqd_count_q) + 11'(fixed_count_q);
        state_d = EMIT_HEADER;
      end else begin
        settle = 1'b1;
        settle_mode = COMMIT_LOST;
        state_d = EMIT_FINISH;
      end
    end

    // Replay a settled map at once, or first look up what its deadline left
    if (settle) begin
      if (deferred_q) begin
        deferred_d = 1'b0;
        resume_d = 1'b1;
        owed_mode_d = settle_mode;
        state_d = EMIT_READ;
      end else begin
        scan_now  = 1'b1;
        scan_mode = settle_mode;
      end
    end

    // A map settled before the restart keeps its lookups, which go on until every placeholder
    // is looked up, and is then replayed. A map whose last beat the framer takes in the restart
    // cycle is replayed at once, or after its deferred lookups. Any other map is dropped. The
    // restart never reaches the buffer port, whose address and write reach every buffer macro.
    if (timeline_restart_i) begin
      reader_flush = 1'b1;
      reader_start = 1'b0;
      seal_now = 1'b0;
      load_header = 1'b0;
      load_eqd = 1'b0;
      load_grant = 1'b0;
      assigned_d = '0;
      if (carry_now) begin
        carry_d = 1'b1;
        if (!resume_q) begin
          deferred_d = 1'b0;
          resume_d = 1'b1;
          owed_mode_d = COMMIT_FALLBACK;
          state_d = EMIT_READ;
        end
      end else begin
        booking_issue = 1'b0;
        scan_now = commit_beat;
        scan_mode = out_fallback ? COMMIT_FALLBACK : COMMIT_NORMAL;
        deferred_d = 1'b0;
        resume_d = 1'b0;
        carry_d = 1'b0;
        emit_buffer_d = 1'b0;
        state_d = EMIT_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EMIT_IDLE;
      emit_buffer_q <= 1'b0;
      kind_q <= MAP_NORMAL;
      index_q <= '0;
      resolved_q <= '0;
      unbooked_q <= '0;
      remaining_q <= '0;
      eqd_index_q <= '0;
      count_q <= '0;
      assigned_q <= '0;
      deferred_q <= 1'b0;
      resume_q <= 1'b0;
      owed_mode_q <= COMMIT_LOST;
      carry_q <= 1'b0;
      booking_pending_q <= 1'b0;
      booking_stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      emit_buffer_q <= emit_buffer_d;
      kind_q <= kind_d;
      index_q <= index_d;
      resolved_q <= resolved_d;
      unbooked_q <= unbooked_d;
      remaining_q <= remaining_d;
      eqd_index_q <= eqd_index_d;
      count_q <= count_d;
      assigned_q <= assigned_d;
      deferred_q <= deferred_d;
      resume_q <= resume_d;
      owed_mode_q <= owed_mode_d;
      carry_q <= carry_d;

      // Track the one booking request in flight, and drop the answer to a
      // request abandoned by a timeline restart or a fallback
      if (booking_issue) begin
        booking_pending_q <= 1'b1;
        booking_stale_q   <= 1'b0;
      end else if (booking_response_i) begin
        booking_pending_q <= 1'b0;
        booking_stale_q   <= 1'b0;
      end
      if (((timeline_restart_i && !carry_now) || abandon) && (booking_pending_q || booking_issue) &&
          !booking_response_i) begin
        booking_stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (booking_issue) begin
      held_entry_q <= ram_rdata_i;
    end
    if (timeline_restart_i && !carry_q) begin
      carry_frame_q <= frame[emit_buffer_q];
    end
  end

  // Write back the booked length of a placeholder
  always_comb begin
    ram_wdata_o = held_entry_q;
    ram_wdata_o.grant.length = booking_words_i;
  end

  assign ram_request_o = ram_request || reader_read;
  assign ram_write_o = ram_write;
  assign ram_buffer_o = emit_buffer_q;
  assign ram_address_o = ram_request ? ram_address : reader_address;
  assign carry_o = carry_q;

  // ---------------------------------------------------------------------------
  // Grant records
  // ---------------------------------------------------------------------------

  elw_map_reader u_reader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (reader_start),
      .count_i      (record_count_q),
      .flush_i      (reader_flush),
      .busy_o       (reader_busy),
      .ram_read_o   (reader_read),
      .ram_address_o(reader_address),
      .ram_data_i   (ram_rdata_i),
      .valid_o      (reader_valid),
      .ready_i      (reader_ready),
      .data_o       (reader_entry),
      .last_o       (reader_last)
  );

  // ---------------------------------------------------------------------------
  // Port register
  // ---------------------------------------------------------------------------

  elw_map_port u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .load_header_i     (load_header),
      .load_eqd_i        (load_eqd),
      .load_grant_i      (load_grant),
      .record_last_i     (record_last),
      .kind_i            (kind_q),
      .count_i           (count_q),
      .frame_i           (emit_frame),
      .eqd_onu_i         (eqd_onu_q[eqd_index_q[EQD_INDEX_W-1:0]]),
      .eqd_value_i       (eqd_value_q[eqd_index_q[EQD_INDEX_W-1:0]]),
      .grant_i           (reader_entry.grant),
      .interrupt_i       (interrupt),
      .timeline_restart_i(timeline_restart_i),
      .port_free_o       (port_free),
      .commit_beat_o     (commit_beat),
      .fallback_o        (out_fallback),
      .abort_owed_o      (abort_owed),
      .m_grant_tvalid_o  (m_grant_tvalid_o),
      .m_grant_tready_i  (m_grant_tready_i),
      .m_grant_tdata_o   (m_grant_tdata_o),
      .m_grant_tlast_o   (m_grant_tlast_o)
  );

  // ---------------------------------------------------------------------------
  // Seal, booking, commit, scan and events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seal_valid_o <= 1'b0;
      booking_request_o <= 1'b0;
      commit_valid_o <= 1'b0;
      scan_valid_o <= 1'b0;
    end else begin
      seal_valid_o <= seal_now;
      booking_request_o <= booking_issue;
      commit_valid_o <= commit_beat || lost_now;
      scan_valid_o <= scan_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seal_now) begin
      seal_frame_o <= emit_frame;
    end
    if (booking_issue) begin
      booking_ref_o <= booking_ref_t'{entry: ram_rdata_i.entry, frame: emit_frame};
    end
    if (commit_beat) begin
      commit_o <= map_commit_t'{
          outcome: out_fallback ? COMMIT_FALLBACK : COMMIT_NORMAL,
          frame: emit_frame
      };
    end else if (lost_now) begin
      commit_o <= map_commit_t'{outcome: COMMIT_LOST, frame: frame[live_buffer]};
    end
    if (scan_now) begin
      scan_buffer_o <= emit_buffer_q;
      scan_mode_o   <= scan_mode;
      scan_frame_o  <= emit_frame;
      scan_old_o    <= carry_q || timeline_restart_i;
    end
  end

  // Events
  elw_map_events #(
      .CHANNEL(CHANNEL)
  ) u_events (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .overrun_i        (overrun),
      .lost_now_i       (lost_now),
      .live_frame_i     (frame[live_buffer][RFRAME_W-1:0]),
      .fallback_commit_i(commit_beat && out_fallback),
      .emit_frame_i     (emit_frame[RFRAME_W-1:0]),
      .event_o          (event_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A map never goes on after the next tick
  `ELW_ASSERT_F(no_map_after_tick, clk_i, rst_ni, !(aged[emit_buffer_q] && in_map))

  `ELW_ASSERT(grants_available, clk_i, rst_ni,
              (state_q == EMIT_GRANTS && !interrupt) |-> (reader_busy || remaining_q == '0))
  `ELW_ASSERT(reader_port_free, clk_i, rst_ni, !(ram_request && reader_read))
  `ELW_ASSERT(reader_counts_match, clk_i, rst_ni,
              (reader_valid && reader_ready && reader_last) |-> (load_grant && record_last))
  `ELW_ASSERT(booking_answered, clk_i, rst_ni, booking_response_i |-> booking_pending_q)

endmodule
