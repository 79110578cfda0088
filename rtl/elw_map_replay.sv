// Map replay and refunds

module elw_map_replay
  import elw_pkg::*;
#(
    localparam int unsigned ADDR_W      = $clog2(MAP_RECORDS),
    localparam int unsigned COUNT_W     = $clog2(MAP_RECORDS + 1),
    localparam int unsigned EQD_COUNT_W = $clog2(MAX_EQD_PER_FRAME + 1),
    localparam int unsigned EQD_INDEX_W = $clog2(MAX_EQD_PER_FRAME)
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           timeline_restart_i,
    input logic           timeline_live_i,
    input onu_entry_t     onu_active_i      [    NUM_ONUS],
    input profile_entry_t profile_active_i  [NUM_PROFILES],

    // Scan requests from the emitter
    input  logic               scan_valid_i,
    input  logic               scan_buffer_i,
    input  map_outcome_e       scan_mode_i,
    input  frame_t             scan_frame_i,
    input  logic               scan_old_i,
    output logic         [1:0] buffer_busy_o,
    output logic               old_busy_o,

    // Buffer contents
    input logic [    COUNT_W-1:0] record_count_i[2],
    input logic [EQD_COUNT_W-1:0] eqd_count_i   [2],
    input onu_t                   eqd_onu_i     [2][MAX_EQD_PER_FRAME],

    // Buffer port
    output logic                    ram_read_o,
    output logic                    ram_buffer_o,
    output logic       [ADDR_W-1:0] ram_address_o,
    input  map_entry_t              ram_rdata_i,

    // Expected arrivals
    output logic        expect_valid_o,
    input  logic        expect_ready_i,
    output expect_rec_t expect_o,

    // Granted bytes
    output logic        granted_valid_o,
    input  logic        granted_ready_i,
    output byte_count_t granted_o,

    // Refunds and lost bookings
    output logic         refund_valid_o,
    input  logic         refund_ready_i,
    output refund_t      refund_o,
    output logic         booking_lost_valid_o,
    input  logic         booking_lost_ready_i,
    output booking_ref_t booking_lost_o
);

  `include "elw_assert.svh"

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_EQD,
    SCAN_RECORDS,
    SCAN_FLUSH,
    SCAN_DONE
  } scan_state_e;

  // Scan queue, one request per buffer
  logic [1:0] pending_q;
  logic [1:0] stale_q;
  logic discard;
  map_outcome_e mode_q[2];
  frame_t frame_q[2];
  logic buffer_q;
  scan_state_e state_q;
  logic [EQD_COUNT_W-1:0] eqd_index_q;
  map_outcome_e mode;
  frame_t frame;
  logic reading;

  // Record stage
  logic reader_start;
  logic reader_busy;
  logic reader_valid;
  logic reader_ready;
  map_entry_t reader_entry;
  logic reader_last;
  logic current_valid_q;
  map_entry_t current_q;
  logic current_active_q;
  profile_t current_profile_q;
  logic current_load;
  logic current_consume;

  // Record class
  logic skip;
  logic window;
  logic kept;
  logic refund;
  logic burst_start;
  logic continuation;
  logic need_flush;
  logic expect_valid_q;
  logic expect_taken;
  logic expect_free;
  logic granted_free;
  logic refund_free;
  logic lost_report;
  logic lost_free;
  logic fits;

  // Burst being gathered
  logic burst_valid_q;
  expect_rec_t burst_q;

  // Output loads
  logic load_eqd;
  logic load_burst;
  logic load_window;
  logic load_granted;
  logic load_refund;
  logic load_booking_lost;
  rframe_t start_frame;
  word_t start_word;

  assign mode = mode_q[buffer_q];
  assign discard = stale_q[buffer_q];
  assign reading = (state_q == SCAN_RECORDS) || (state_q == SCAN_EQD);
  assign frame = frame_q[buffer_q];
  assign buffer_busy_o = pending_q;

  // ---------------------------------------------------------------------------
  // Scan sequence
  // ---------------------------------------------------------------------------

  assign reader_start = (state_q == SCAN_IDLE) && pending_q[buffer_q] &&
      (record_count_i[buffer_q] != '0);

  // Keep scanning across a restart. The maps asked for before it were committed or lost, so
  // their granted bytes, refunds and lost bookings still go out, and only their expected
  // arrivals belong to the old timeline and are dropped. The emitter marks the scans of maps
  // settled before the restart that it asks for in the restart cycle or later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (timeline_restart_i) begin
          stale_q[b] <= 1'b1;
        end else if (scan_valid_i && scan_buffer_i == 1'(b)) begin
          stale_q[b] <= scan_old_i;
        end
      end
    end
  end

  // Flag the work left from the old timeline, which the restart sweep of the booking store waits
  // for, so that each lost booking is counted before the sweep counts what remains
  assign old_busy_o = ((pending_q & stale_q) != '0) || (scan_valid_i && scan_old_i) ||
      booking_lost_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      buffer_q <= 1'b0;
      state_q <= SCAN_IDLE;
      eqd_index_q <= '0;
    end else begin
      if (scan_valid_i) begin
        pending_q[scan_buffer_i] <= 1'b1;
      end

      unique case (state_q)
        // Turn to the other buffer when only that one waits. The emitter starts a new
        // timeline at buffer 0, wherever the scans of the old one ended.
        SCAN_IDLE: begin
          eqd_index_q <= '0;
          if (pending_q[buffer_q]) begin
            if (mode != COMMIT_LOST && eqd_count_i[buffer_q] != '0) begin
              state_q <= SCAN_EQD;
            end else begin
              state_q <= SCAN_RECORDS;
            end
          end else if (pending_q[!buffer_q]) begin
            buffer_q <= !buffer_q;
          end
        end

        SCAN_EQD: begin
          if (load_eqd) begin
            eqd_index_q <= eqd_index_q + 1'b1;
            if (eqd_index_q + 1'b1 == eqd_count_i[buffer_q]) begin
              state_q <= SCAN_RECORDS;
            end
          end
        end

        SCAN_RECORDS: begin
          if (!reader_busy && !current_valid_q) begin
            state_q <= SCAN_FLUSH;
          end
        end

        SCAN_FLUSH: begin
          if (!burst_valid_q || load_burst) begin
            state_q <= SCAN_DONE;
          end
        end

        SCAN_DONE: begin
          pending_q[buffer_q] <= 1'b0;
          buffer_q <= !buffer_q;
          state_q <= SCAN_IDLE;
        end

        default: begin
          state_q <= SCAN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_valid_i) begin
      mode_q[scan_buffer_i]  <= scan_mode_i;
      frame_q[scan_buffer_i] <= scan_frame_i;
    end
  end

  elw_map_reader u_reader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (reader_start),
      .count_i      (record_count_i[buffer_q]),
      .flush_i      (1'b0),
      .busy_o       (reader_busy),
      .ram_read_o   (ram_read_o),
      .ram_address_o(ram_address_o),
      .ram_data_i   (ram_rdata_i),
      .valid_o      (reader_valid),
      .ready_i      (reader_ready),
      .data_o       (reader_entry),
      .last_o       (reader_last)
  );

  assign ram_buffer_o = buffer_q;

  // ---------------------------------------------------------------------------
  // Record stage
  // ---------------------------------------------------------------------------

  // Look up the ONU here so the profile mux sees a registered index
  assign current_load = reader_valid && (!current_valid_q || current_consume);
  assign reader_ready = current_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
    end else if (current_load) begin
      current_valid_q <= 1'b1;
    end else if (current_consume) begin
      current_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (current_load) begin
      current_q <= reader_entry;
      current_active_q <= onu_active_i[reader_entry.grant.onu].active;
      current_profile_q <= onu_active_i[reader_entry.grant.onu].profile;
    end
  end

  // Classify the record for the outcome of its map
  assign skip = current_q.placeholder && (current_q.grant.length == '0);
  assign window = current_q.grant.flags.ranging;
  assign kept = (mode == COMMIT_NORMAL) ? !skip :
      (mode == COMMIT_FALLBACK) ? current_q.grant.flags.fixed : 1'b0;
  assign refund = !skip && !window && !kept;
  assign burst_start = kept && !window && current_q.grant.flags.first;
  assign continuation = kept && !window && !current_q.grant.flags.first;
  assign need_flush = burst_valid_q && kept && (window || current_q.grant.flags.first);

  // Offer expected arrivals only while the timeline is live. A record held
  // across a word reset belongs to the old timeline, so the restart drops it.
  assign expect_valid_o = expect_valid_q && timeline_live_i;
  assign expect_taken = expect_valid_o && expect_ready_i;
  assign expect_free = !expect_valid_q || expect_taken || discard;
  assign granted_free = !granted_valid_o || granted_ready_i;
  assign refund_free = !refund_valid_o || refund_ready_i;
  assign lost_report = refund && current_q.placeholder;
  assign lost_free = !booking_lost_valid_o || booking_lost_ready_i;
  assign fits = (!(kept && window) || expect_free) && (!(kept && !window) || granted_free) &&
      (!refund || refund_free) && (!lost_report || lost_free);

  always_comb begin
    load_eqd = 1'b0;
    load_burst = 1'b0;
    load_window = 1'b0;
    load_granted = 1'b0;
    load_refund = 1'b0;
    load_booking_lost = 1'b0;
    current_consume = 1'b0;

    unique case (state_q)
      SCAN_EQD: begin
        load_eqd = expect_free;
      end

      // Send a gathered burst before the record that ends it
      SCAN_RECORDS: begin
        if (current_valid_q) begin
          if (need_flush) begin
            load_burst = expect_free;
          end else if (fits) begin
            current_consume = 1'b1;
            load_window = kept && window;
            load_granted = kept && !window;
            load_refund = refund;
            load_booking_lost = lost_report;
          end
        end
      end

      SCAN_FLUSH: begin
        load_burst = burst_valid_q && expect_free;
      end

      default: begin
      end
    endcase

    if (timeline_restart_i) begin
      load_eqd = 1'b0;
      load_burst = 1'b0;
      load_window = 1'b0;
      load_granted = 1'b0;
      load_refund = 1'b0;
      load_booking_lost = 1'b0;
      current_consume = 1'b0;
    end
  end

  // Move a start word past the frame end into the next frame
  always_comb begin
    if (current_q.grant.start_word >= word_t'(WORDS_PER_FRAME)) begin
      start_frame = frame[RFRAME_W-1:0] + 1'b1;
      start_word  = current_q.grant.start_word - word_t'(WORDS_PER_FRAME);
    end else begin
      start_frame = frame[RFRAME_W-1:0];
      start_word  = current_q.grant.start_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst gathering
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
    end else if (timeline_restart_i) begin
      burst_valid_q <= 1'b0;
    end else if (current_consume && burst_start) begin
      burst_valid_q <= 1'b1;
    end else if (load_burst) begin
      burst_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (current_consume && burst_start) begin
      burst_q <= expect_rec_t'{
          kind: EXPECT_BURST,
          deactivated: !current_active_q,
          onu: current_q.grant.onu,
          frame: start_frame,
          word: start_word,
          length: window_len_t'(current_q.grant.length),
          rx_reset_offset: profile_active_i[current_profile_q].rx_reset_offset,
          agc_reset_offset: profile_active_i[current_profile_q].agc_reset_offset,
          cdr_lock_offset: profile_active_i[current_profile_q].cdr_lock_offset
      };
    end else if (current_consume && continuation) begin
      burst_q.length <= burst_q.length + window_len_t'(current_q.grant.length);
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      granted_valid_o <= 1'b0;
      refund_valid_o <= 1'b0;
      booking_lost_valid_o <= 1'b0;
    end else begin
      if (timeline_restart_i) begin
        expect_valid_q <= 1'b0;
      end else if ((load_eqd || load_burst || load_window) && !discard) begin
        expect_valid_q <= 1'b1;
      end else if (expect_taken) begin
        expect_valid_q <= 1'b0;
      end

      if (load_granted) begin
        granted_valid_o <= 1'b1;
      end else if (granted_ready_i) begin
        granted_valid_o <= 1'b0;
      end

      if (load_refund) begin
        refund_valid_o <= 1'b1;
      end else if (refund_ready_i) begin
        refund_valid_o <= 1'b0;
      end

      if (load_booking_lost) begin
        booking_lost_valid_o <= 1'b1;
      end else if (booking_lost_ready_i) begin
        booking_lost_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_eqd) begin
      expect_o <= expect_rec_t'{
          kind: EXPECT_EQD,
          deactivated: 1'b0,
          onu: eqd_onu_i[buffer_q][eqd_index_q[EQD_INDEX_W-1:0]],
          frame: frame[RFRAME_W-1:0],
          word: '0,
          length: '0,
          rx_reset_offset: '0,
          agc_reset_offset: '0,
          cdr_lock_offset: '0
      };
    end else if (load_burst) begin
      expect_o <= burst_q;
    end else if (load_window) begin
      expect_o <= expect_rec_t'{
          kind: EXPECT_WINDOW,
          deactivated: 1'b0,
          onu: current_q.grant.onu,
          frame: start_frame,
          word: start_word,
          length: {current_q.grant.length_high, current_q.grant.length},
          rx_reset_offset: '0,
          agc_reset_offset: '0,
          cdr_lock_offset: '0
      };
    end

    if (load_granted) begin
      granted_o <= byte_count_t'{
          queue: current_q.grant.queue,
          bytes: COUNTER_W'({current_q.grant.length, 3'b000})
      };
    end

    if (load_refund) begin
      refund_o <= refund_t'{queue: current_q.grant.queue, words: current_q.grant.length};
    end

    if (load_booking_lost) begin
      booking_lost_o <= booking_ref_t'{entry: current_q.entry, frame: frame};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ELW_ASSERT_STREAM(expect_stream, clk_i, rst_ni && !timeline_restart_i, expect_valid_q,
                     expect_taken, expect_o)
  `ELW_ASSERT_STREAM(granted_stream, clk_i, rst_ni, granted_valid_o, granted_ready_i, granted_o)
  `ELW_ASSERT_STREAM(refund_stream, clk_i, rst_ni, refund_valid_o, refund_ready_i, refund_o)
  `ELW_ASSERT_STREAM(lost_stream, clk_i, rst_ni, booking_lost_valid_o, booking_lost_ready_i,
                     booking_lost_o)

  `ELW_ASSERT(scan_slot_free, clk_i, rst_ni, scan_valid_i |-> !pending_q[scan_buffer_i])
  `ELW_ASSERT(reader_ends_scan, clk_i, rst_ni,
              (reader_valid && reader_ready && reader_last) |-> reading)
  `ELW_ASSERT_F(records_in_order, clk_i, rst_ni, !(current_valid_q && !reading))

endmodule
