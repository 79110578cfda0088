// Burst receiver control

module elw_brx
  import elw_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        core_up_i,
    input  frame_t      word_frame_i,
    input  word_t       word_count_i,
    input  logic        expect_valid_i,
    output logic        expect_ready_o,
    input  expect_rec_t expect_i,
    output logic        rx_event_valid_o,
    input  logic        rx_event_ready_i,
    output rx_event_t   rx_event_o,
    output logic        phy_rx_reset_o,
    output logic        phy_agc_reset_o,
    output logic        phy_cdr_lock_o,
    input  logic        phy_delimiter_i
);

  `include "elw_assert.svh"

  localparam int unsigned TABLE_DEPTH = EXPECTED_RECORDS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned OFFSET_W = 19;
  localparam logic signed [OFFSET_W-1:0] FRAME_WORDS = OFFSET_W'(WORDS_PER_FRAME);
  localparam logic signed [OFFSET_W-1:0] TWO_FRAME_WORDS = OFFSET_W'(2 * WORDS_PER_FRAME);
  localparam int unsigned WINDOW_REACH = 2;

  // Records are armed this many words ahead of their first strobe. The lead
  // covers the arming pipeline, the window reach and a residual of -8.
  // Commit checks keep strobe offsets inside each burst's overhead, so the
  // arming words of successive records never run backwards.
  localparam int unsigned ARM_LEAD = 20;

  typedef struct packed {
    rframe_t frame;
    word_t   word;
  } position_t;

  typedef struct packed {
    expect_rec_t record;
    logic [7:0]  lead;
    position_t   arm;
  } prefetch_t;

  typedef logic signed [RESIDUAL_W-1:0] residual_t;

  // Strobe and window positions are kept for a zero residual and shifted by
  // the slot's residual when compared, so a slot follows its ONU's tracked
  // residual until the word before its first strobe.
  typedef struct packed {
    logic      window;
    logic      deactivated;
    onu_t      onu;
    rframe_t   frame;
    word_t     word;
    logic      tracked;
    residual_t residual;
    logic      frozen;
    position_t rx_decision;
    position_t agc_decision;
    position_t cdr_decision;
    position_t open;
    position_t close;
    logic      rx_pending;
    logic      agc_pending;
    logic      cdr_pending;
    logic      opened;
    logic      closed;
    logic      matched;
    logic      hit;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Position arithmetic on the 16-bit frame field
  // ---------------------------------------------------------------------------

  function automatic position_t normalize(rframe_t frame, logic signed [OFFSET_W-1:0] offset);
    position_t result;
    if (offset < 0) begin
      result.frame = frame - 1'b1;
      result.word  = word_t'(offset + FRAME_WORDS);
    end else if (offset < FRAME_WORDS) begin
      result.frame = frame;
      result.word  = word_t'(offset);
    end else if (offset < TWO_FRAME_WORDS) begin
      result.frame = frame + 1'b1;
      result.word  = word_t'(offset - FRAME_WORDS);
    end else begin
      result.frame = frame + RFRAME_W'(2);
      result.word  = word_t'(offset - TWO_FRAME_WORDS);
    end
    return result;
  endfunction

  function automatic position_t shift(position_t base, logic signed [RESIDUAL_W:0] delta);
    return normalize(base.frame, OFFSET_W'(base.word) + OFFSET_W'(delta));
  endfunction

  // True when a lies before b in serial order
  function automatic logic precedes(position_t a, position_t b);
    rframe_t difference = a.frame - b.frame;
    if (difference == '0) begin
      return a.word < b.word;
    end
    return difference[RFRAME_W-1];
  endfunction

  function automatic logic frame_before(rframe_t a, rframe_t b);
    rframe_t difference = a - b;
    return difference[RFRAME_W-1];
  endfunction

  // Words from one position to a later one at most a frame away
  function automatic word_t distance(position_t from, position_t to);
    logic [WORD_W:0] span = {1'b0, to.word} - {1'b0, from.word};
    if (from.frame != to.frame) begin
      span = span + (WORD_W + 1)'(WORDS_PER_FRAME);
    end
    return word_t'(span);
  endfunction

  position_t now;
  position_t pulse_position_q;
  logic pulse_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Positions carry the 16-bit frame field, compared in serial order
  frame_t frame_in;
  /* verilator lint_on UNUSEDSIGNAL */

  assign frame_in = word_frame_i;
  assign now = '{frame: frame_in[RFRAME_W-1:0], word: word_count_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_position_q <= '0;
      pulse_q <= 1'b0;
    end else begin
      pulse_position_q <= now;
      pulse_q <= phy_delimiter_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Record table
  // ---------------------------------------------------------------------------

  logic [TABLE_ADDR_W-1:0] write_pointer_q;
  logic [TABLE_ADDR_W-1:0] read_pointer_q;
  logic [TABLE_ADDR_W:0] stored_q;
  logic intake;
  logic store;
  logic eqd_notice;
  logic read_issue;
  logic read_pending_q;
  logic staged_valid_q;
  expect_rec_t table_read;
  expect_rec_t staged_q;
  logic [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_level;
  logic prefetch_push_ready;

  assign expect_ready_o = (stored_q != (TABLE_ADDR_W + 1)'(TABLE_DEPTH));
  assign intake = expect_valid_i && expect_ready_o;
  assign store = intake && (expect_i.kind == EXPECT_BURST || expect_i.kind == EXPECT_WINDOW);
  assign eqd_notice = intake && (expect_i.kind == EXPECT_EQD);
  assign read_issue = (stored_q != '0) &&
      (32'(prefetch_level) + 32'(read_pending_q) + 32'(staged_valid_q) < PREFETCH_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
      staged_valid_q <= 1'b0;
    end else begin
      if (store) begin
        write_pointer_q <= (write_pointer_q == TABLE_ADDR_W'(TABLE_DEPTH - 1)) ? '0 :
            write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == TABLE_ADDR_W'(TABLE_DEPTH - 1)) ? '0 :
            read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + (TABLE_ADDR_W + 1)'(store) - (TABLE_ADDR_W + 1)'(read_issue);
      read_pending_q <= read_issue;
      staged_valid_q <= read_pending_q;
    end
  end

  elw_ram_1r1w #(
      .WIDTH($bits(expect_rec_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read_issue),
      .raddr_i(read_pointer_q),
      .rdata_o(table_read),
      .write_i(store),
      .waddr_i(write_pointer_q),
      .wdata_i(expect_i)
  );

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      staged_q <= table_read;
    end
  end

  // Work out the arming word of each record read ahead
  prefetch_t staged_entry;
  logic [7:0] largest_offset;

  always_comb begin
    largest_offset = staged_q.rx_reset_offset;
    if (staged_q.agc_reset_offset > largest_offset) largest_offset = staged_q.agc_reset_offset;
    if (staged_q.cdr_lock_offset > largest_offset) largest_offset = staged_q.cdr_lock_offset;
    staged_entry.record = staged_q;
    staged_entry.lead = (staged_q.kind == EXPECT_BURST) ? largest_offset : '0;
    staged_entry.arm = normalize(staged_q.frame, OFFSET_W'(staged_q.word) -
                                 OFFSET_W'(staged_entry.lead) - OFFSET_W'(ARM_LEAD));
  end

  logic prefetch_valid;
  prefetch_t prefetch_head;
  logic arm_start;

  elw_fifo_sync #(
      .WIDTH($bits(prefetch_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(staged_valid_q),
      .wr_ready_o(prefetch_push_ready),
      .wr_data_i (staged_entry),
      .rd_valid_o(prefetch_valid),
      .rd_ready_i(arm_start),
      .rd_data_o (prefetch_head),
      .level_o   (prefetch_level)
  );

  // ---------------------------------------------------------------------------
  // Residual tracking
  // ---------------------------------------------------------------------------

  // An EqD notice keeps the residual reached so far for the bursts of earlier
  // maps and starts the tracked residual again from zero. The notice expires
  // two frames after its effective frame, once every burst of an earlier map
  // is over, so the serial frame comparison never wraps.
  residual_t tracked_q[NUM_ONUS];
  residual_t kept_q[NUM_ONUS];
  rframe_t eqd_frame_q[NUM_ONUS];
  logic [NUM_ONUS-1:0] eqd_valid_q;
  logic [ONU_W-1:0] sweep_q;
  logic sweep_expire;
  rframe_t sweep_age;
  logic update_valid;
  onu_t update_onu;
  residual_t update_residual;

  assign sweep_age = now.frame - eqd_frame_q[sweep_q];
  assign sweep_expire = eqd_valid_q[sweep_q] && !sweep_age[RFRAME_W-1] && (sweep_age >= 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      eqd_valid_q <= '0;
      for (int onu = 0; onu < NUM_ONUS; onu++) begin
        tracked_q[onu] <= '0;
        kept_q[onu] <= '0;
      end
    end else begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_expire) begin
        eqd_valid_q[sweep_q] <= 1'b0;
      end

      // Apply a match first, then a notice for the same ONU
      for (int onu = 0; onu < NUM_ONUS; onu++) begin
        residual_t latest;
        latest = tracked_q[onu];
        if (update_valid && update_onu == ONU_W'(onu)) begin
          latest = update_residual;
        end
        if (eqd_notice && expect_i.onu == ONU_W'(onu)) begin
          kept_q[onu] <= latest;
          tracked_q[onu] <= '0;
          eqd_valid_q[onu] <= 1'b1;
        end else begin
          tracked_q[onu] <= latest;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (eqd_notice) begin
      eqd_frame_q[expect_i.onu] <= expect_i.frame;
    end
  end

  // Follow a residual update or an EqD notice until the residual is frozen
  function automatic slot_t follow(slot_t slot, logic update, onu_t onu, residual_t residual,
                                   logic notice, onu_t notice_onu, rframe_t notice_frame);
    slot_t result = slot;
    if (!slot.frozen && !slot.window) begin
      if (update && slot.tracked && slot.onu == onu) begin
        result.residual = residual;
      end
      if (notice && slot.onu == notice_onu) begin
        if (frame_before(slot.frame, notice_frame)) begin
          result.tracked = 1'b0;
        end else begin
          result.residual = '0;
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Arming pipeline
  // ---------------------------------------------------------------------------

  logic [SLOT_W:0] slots_used_q;
  logic [2:0] arming_count;
  logic first_valid_q;
  expect_rec_t first_record_q;
  logic [7:0] first_lead_q;
  logic second_valid_q;
  slot_t second_q;
  logic [7:0] second_rx_offset_q;
  logic [7:0] second_agc_offset_q;
  logic [7:0] second_cdr_offset_q;
  len_t second_length_q;
  logic [OFFSET_W-1:0] second_earliest_q;
  logic third_valid_q;
  slot_t third_q;
  position_t third_earliest_q;
  logic late;
  logic arm_write;

  assign arm_start = prefetch_valid && !precedes(
      now, prefetch_head.arm
  ) && (32'(slots_used_q) + 32'(arming_count) < SLOTS);
  assign arming_count = 3'(first_valid_q) + 3'(second_valid_q) + 3'(third_valid_q);

  // Look up the residual and lay out the positions relative to the record frame
  logic first_tracked;
  residual_t first_residual;
  slot_t first_slot;
  logic signed [OFFSET_W-1:0] first_earliest;

  always_comb begin
    first_tracked = !(eqd_valid_q[first_record_q.onu] &&
                      frame_before(first_record_q.frame, eqd_frame_q[first_record_q.onu]));
    first_residual = first_tracked ? tracked_q[first_record_q.onu] : kept_q[first_record_q.onu];
    if (update_valid && update_onu == first_record_q.onu && first_tracked) begin
      first_residual = update_residual;
    end

    first_slot = '0;
    first_slot.window = (first_record_q.kind == EXPECT_WINDOW);
    first_slot.deactivated = first_record_q.deactivated;
    first_slot.onu = first_record_q.onu;
    first_slot.frame = first_record_q.frame;
    first_slot.word = first_record_q.word;
    if (first_record_q.kind == EXPECT_WINDOW) begin
      first_slot.frozen = 1'b1;
      first_earliest = OFFSET_W'(first_record_q.word);
    end else begin
      first_slot.tracked = first_tracked;
      first_slot.residual = first_residual;
      first_slot.rx_pending = 1'b1;
      first_slot.agc_pending = 1'b1;
      first_slot.cdr_pending = 1'b1;
      first_earliest = OFFSET_W'(first_record_q.word) + OFFSET_W'(first_residual) -
          OFFSET_W'(first_lead_q) - OFFSET_W'(WINDOW_REACH);
    end
  end

  // Normalize every position of the record
  slot_t second_slot;

  always_comb begin
    logic signed [OFFSET_W-1:0] start;
    start = OFFSET_W'(second_q.word);
    second_slot = follow(second_q, update_valid, update_onu, update_residual, eqd_notice,
                         expect_i.onu, expect_i.frame);
    second_slot.rx_decision = normalize(second_q.frame, start - 1 - OFFSET_W'(second_rx_offset_q));
    second_slot.agc_decision =
        normalize(second_q.frame, start - 1 - OFFSET_W'(second_agc_offset_q));
    second_slot.cdr_decision =
        normalize(second_q.frame, start - 1 - OFFSET_W'(second_cdr_offset_q));
    if (second_q.window) begin
      second_slot.open  = normalize(second_q.frame, start);
      second_slot.close = normalize(second_q.frame, start + OFFSET_W'(second_length_q) - 1);
    end else begin
      second_slot.open  = normalize(second_q.frame, start - OFFSET_W'(WINDOW_REACH));
      second_slot.close = normalize(second_q.frame, start + OFFSET_W'(WINDOW_REACH));
    end
  end

  // Drop a record whose first strobe or window word has passed
  assign late = third_valid_q && precedes(third_earliest_q, now);
  assign arm_write = third_valid_q && !late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
      third_valid_q  <= 1'b0;
    end else begin
      first_valid_q  <= arm_start;
      second_valid_q <= first_valid_q;
      third_valid_q  <= second_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm_start) begin
      first_record_q <= prefetch_head.record;
      first_lead_q   <= prefetch_head.lead;
    end
    if (first_valid_q) begin
      second_q <= first_slot;
      second_rx_offset_q <= first_record_q.rx_reset_offset;
      second_agc_offset_q <= first_record_q.agc_reset_offset;
      second_cdr_offset_q <= first_record_q.cdr_lock_offset;
      second_length_q <= first_record_q.length;
      second_earliest_q <= first_earliest;
    end
    if (second_valid_q) begin
      third_q <= second_slot;
      third_earliest_q <= normalize(second_q.frame, second_earliest_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Armed slots
  // ---------------------------------------------------------------------------

  slot_t slot_q[SLOTS];
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] tail_q;
  logic [SLOTS-1:0] fire_rx;
  logic [SLOTS-1:0] fire_agc;
  logic [SLOTS-1:0] fire_cdr;
  logic [SLOTS-1:0] at_open;
  logic [SLOTS-1:0] past_close;
  logic [SLOTS-1:0] candidate;
  position_t pulse_shifted[SLOTS];

  // Compare each slot with the word shifted back by its residual
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      position_t now_shifted;
      now_shifted = shift(now, -(RESIDUAL_W + 1)'(slot_q[i].residual));
      pulse_shifted[i] = shift(pulse_position_q, -(RESIDUAL_W + 1)'(slot_q[i].residual));
      fire_rx[i] = slot_valid_q[i] && slot_q[i].rx_pending &&
          (slot_q[i].rx_decision == now_shifted);
      fire_agc[i] = slot_valid_q[i] && slot_q[i].agc_pending &&
          (slot_q[i].agc_decision == now_shifted);
      fire_cdr[i] = slot_valid_q[i] && slot_q[i].cdr_pending &&
          (slot_q[i].cdr_decision == now_shifted);
      at_open[i] = slot_valid_q[i] && (slot_q[i].open == pulse_shifted[i]);
      past_close[i] = slot_valid_q[i] && !precedes(pulse_shifted[i], slot_q[i].close);
      candidate[i] = slot_valid_q[i] && !slot_q[i].closed && !slot_q[i].matched &&
          (slot_q[i].opened || at_open[i]);
    end
  end

  // Give a pulse to the oldest open window that contains it
  logic select_valid;
  logic [SLOT_W-1:0] select_index;

  always_comb begin
    select_valid = 1'b0;
    select_index = '0;
    for (int k = 0; k < SLOTS; k++) begin
      logic [SLOT_W-1:0] index;
      index = head_q + SLOT_W'(k);
      if (!select_valid && candidate[index]) begin
        select_valid = 1'b1;
        select_index = index;
      end
    end
  end

  // Retire the head slot once its window is over. A residual that moves back
  // after arming can carry a strobe word into the past, so a closed window
  // retires its slot whatever strobes are left.
  logic head_window;
  logic head_closed;
  logic head_matched;
  logic head_strobing;
  logic head_done;
  logic head_reports;
  logic retire;
  logic pulse_event_valid_q;
  logic event_ready;

  assign head_window = slot_q[head_q].window;
  assign head_closed = slot_q[head_q].closed;
  assign head_matched = slot_q[head_q].matched;
  assign head_strobing = slot_q[head_q].rx_pending || slot_q[head_q].agc_pending ||
      slot_q[head_q].cdr_pending;
  assign head_done = slot_valid_q[head_q] && (head_closed || (head_matched && !head_strobing));
  assign head_reports = head_window ? !slot_q[head_q].hit : !head_matched;
  assign retire = head_done &&
      (!head_reports || !core_up_i || (event_ready && !pulse_event_valid_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      slots_used_q <= '0;
      phy_rx_reset_o <= 1'b0;
      phy_agc_reset_o <= 1'b0;
      phy_cdr_lock_o <= 1'b0;
    end else begin
      phy_rx_reset_o  <= |fire_rx;
      phy_agc_reset_o <= |fire_agc;
      phy_cdr_lock_o  <= |fire_cdr;
      if (arm_write) begin
        slot_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      slots_used_q <= slots_used_q + (SLOT_W + 1)'(arm_write) - (SLOT_W + 1)'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_q[i] <= follow(
          slot_q[i],
          update_valid,
          update_onu,
          update_residual,
          eqd_notice,
          expect_i.onu,
          expect_i.frame
      );
      if (fire_rx[i]) slot_q[i].rx_pending <= 1'b0;
      if (fire_agc[i]) slot_q[i].agc_pending <= 1'b0;
      if (fire_cdr[i]) slot_q[i].cdr_pending <= 1'b0;

      // Freeze the residual at the first strobe or window word
      if (fire_rx[i] || fire_agc[i] || fire_cdr[i] || at_open[i]) begin
        slot_q[i].frozen <= 1'b1;
      end
      if (at_open[i]) slot_q[i].opened <= 1'b1;
      if (past_close[i]) slot_q[i].closed <= 1'b1;
      if (pulse_q && select_valid && select_index == SLOT_W'(i)) begin
        if (slot_q[i].window) slot_q[i].hit <= 1'b1;
        else slot_q[i].matched <= 1'b1;
      end
    end
    if (arm_write) begin
      slot_q[tail_q] <= follow(
          third_q,
          update_valid,
          update_onu,
          update_residual,
          eqd_notice,
          expect_i.onu,
          expect_i.frame
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Delimiter results
  // ---------------------------------------------------------------------------

  // Copy what the result needs, then work it out a cycle later
  typedef enum logic [1:0] {
    PULSE_UNEXPECTED,
    PULSE_MATCH,
    PULSE_RANGING
  } pulse_kind_e;

  typedef struct packed {
    logic      deactivated;
    onu_t      onu;
    rframe_t   frame;
    word_t     word;
    residual_t residual;
    word_t     into;
  } match_copy_t;

  logic matched_valid_q;
  pulse_kind_e matched_kind_q;
  match_copy_t matched_slot_q;
  position_t matched_position_q;
  rx_event_t pulse_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched_valid_q <= 1'b0;
      matched_kind_q  <= PULSE_UNEXPECTED;
    end else begin
      matched_valid_q <= pulse_q;
      if (!select_valid) begin
        matched_kind_q <= PULSE_UNEXPECTED;
      end else if (slot_q[select_index].window) begin
        matched_kind_q <= PULSE_RANGING;
      end else begin
        matched_kind_q <= PULSE_MATCH;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pulse_q) begin
      matched_slot_q.deactivated <= slot_q[select_index].deactivated;
      matched_slot_q.onu <= slot_q[select_index].onu;
      matched_slot_q.frame <= slot_q[select_index].frame;
      matched_slot_q.word <= slot_q[select_index].word;
      matched_slot_q.residual <= slot_q[select_index].residual;
      matched_slot_q.into <= distance(slot_q[select_index].open, pulse_shifted[select_index]);
      matched_position_q <= pulse_position_q;
    end
  end

  // Saturate the measured residual to the field
  logic signed [5:0] measured;
  residual_t measured_saturated;
  rx_event_t pulse_event;
  logic update_allowed;

  always_comb begin
    measured = 6'(signed'({1'b0, matched_slot_q.into})) - 6'(WINDOW_REACH) +
        6'(matched_slot_q.residual);
    if (measured > 6'sd7) measured_saturated = 4'sd7;
    else if (measured < -6'sd8) measured_saturated = -4'sd8;
    else measured_saturated = RESIDUAL_W'(measured);

    pulse_event = '0;
    pulse_event.deactivated = matched_slot_q.deactivated;
    pulse_event.onu = matched_slot_q.onu;
    pulse_event.frame = matched_slot_q.frame;
    case (matched_kind_q)
      PULSE_MATCH: begin
        pulse_event.kind = RX_MATCH;
        pulse_event.word = matched_slot_q.word + word_t'(measured);
        pulse_event.residual = measured_saturated;
      end
      PULSE_RANGING: begin
        pulse_event.kind = RX_RANGING;
        pulse_event.word = matched_slot_q.into;
      end
      default: begin
        pulse_event.kind = RX_UNEXPECTED;
        pulse_event.deactivated = 1'b0;
        pulse_event.onu = '0;
        pulse_event.frame = matched_position_q.frame;
        pulse_event.word = matched_position_q.word;
      end
    endcase

    update_allowed = !(eqd_valid_q[matched_slot_q.onu] &&
                       frame_before(matched_slot_q.frame, eqd_frame_q[matched_slot_q.onu]));
  end

  assign update_valid = matched_valid_q && (matched_kind_q == PULSE_MATCH) && update_allowed;
  assign update_onu = matched_slot_q.onu;
  assign update_residual = measured_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_event_valid_q <= 1'b0;
    end else begin
      pulse_event_valid_q <= matched_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (matched_valid_q) begin
      pulse_event_q <= pulse_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Result events
  // ---------------------------------------------------------------------------

  // Results are not kept while the core is down, since it would discard them
  rx_event_t retire_event;
  logic event_push;
  rx_event_t event_data;
  logic [31:0] late_count_q;
  logic [31:0] dropped_count_q;

  always_comb begin
    retire_event = '0;
    retire_event.kind = head_window ? RX_SILENT_WINDOW : RX_MISSING;
    retire_event.deactivated = slot_q[head_q].deactivated;
    retire_event.onu = slot_q[head_q].onu;
    retire_event.frame = slot_q[head_q].frame;
    retire_event.word = slot_q[head_q].word;
    if (!head_window) begin
      retire_event.word = slot_q[head_q].word + word_t'(slot_q[head_q].residual);
    end
  end

  assign event_push = core_up_i && (pulse_event_valid_q || (retire && head_reports));
  assign event_data = pulse_event_valid_q ? pulse_event_q : retire_event;

  elw_fifo_sync #(
      .WIDTH($bits(rx_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (!core_up_i),
      .wr_valid_i(event_push),
      .wr_ready_o(event_ready),
      .wr_data_i (event_data),
      .rd_valid_o(rx_event_valid_o),
      .rd_ready_i(rx_event_ready_i),
      .rd_data_o (rx_event_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The result buffer level is not needed, only its ready
      .level_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Count late records and lost results for the testbench
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_count_q <= '0;
      dropped_count_q <= '0;
    end else begin
      if (late) begin
        late_count_q <= late_count_q + 1'b1;
      end
      if (event_push && !event_ready) begin
        dropped_count_q <= dropped_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ELW_ASSERT_F(table_in_range, clk_i, rst_ni, stored_q <= (TABLE_ADDR_W + 1)'(TABLE_DEPTH))
  `ELW_ASSERT_F(slots_in_range, clk_i, rst_ni, slots_used_q <= (SLOT_W + 1)'(SLOTS))
  `ELW_ASSERT_F(prefetch_has_room, clk_i, rst_ni, !(staged_valid_q && !prefetch_push_ready))
  `ELW_ASSERT_F(free_slot_written, clk_i, rst_ni, !(arm_write && slot_valid_q[tail_q]))
  `ELW_ASSERT_STREAM(event_held, clk_i, rst_ni && core_up_i, rx_event_valid_o, rx_event_ready_i,
                     rx_event_o)

endmodule
