// Reserved list builder

module elw_plc_reserve
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0,
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned GAP_INDEX_W = $clog2(PERIODIC_ENTRIES + 3)
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic               start_i,
    input logic               abort_i,
    input logic [PHASE_W-1:0] phase_i,
    input logic               head_shadow_i,

    // Costs of the build
    input logic [POS_W-1:0] margin_i,
    input logic [POS_W-1:0] pre_i    [NUM_PROFILES],
    input logic [POS_W-1:0] ovh_max_i,

    // Tables and plan of the build
    input onu_entry_t                onu_active_i  [NUM_ONUS],
    input logic       [NUM_ONUS-1:0] blocked_onus_i,

    // Shadow tables for the head of a commit's first frame
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the profile of each ONU and the head of each profile are read
    input onu_entry_t     onu_shadow_i    [    NUM_ONUS],
    input profile_entry_t profile_shadow_i[NUM_PROFILES],
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                      slices_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slice ends of T - 1 and the slice starts of T + 1 take part
    input frame_slices_t             slices_prev_i,
    input frame_slices_t             slices_this_i,
    input frame_slices_t             slices_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [POS_W-1:0] tail_length_i,

    // Walk over the bank that holds the head of T + 1
    input logic            walk_valid_i,
    input logic            walk_build_i,
    input entry_index_t    walk_index_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The head of the next frame needs only where each entry starts
    input periodic_entry_t walk_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Active bank reads
    output logic            active_req_o,
    output entry_index_t    active_addr_o,
    input  periodic_entry_t active_rdata_i,

    // Reserved list writes
    output logic                        rl_write_o,
    output logic       [RL_INDEX_W-1:0] rl_write_addr_o,
    output map_entry_t                  rl_record_o,
    output logic       [     POS_W-1:0] rl_start_o,
    output logic       [     POS_W-1:0] rl_end_o,

    // Allocator
    output logic            preload_valid_o,
    input  logic            preload_ready_i,
    output fixed_preload_t  preload_o,
    output logic            budget_valid_o,
    output channel_budget_t budget_o,

    // Dropped fixed entries and suspended entries
    output logic   drop_valid_o,
    output logic   suspend_valid_o,
    output queue_t event_queue_o,

    // Results
    output logic                     done_o,
    output logic [        POS_W-1:0] limit_o,
    output logic [        POS_W-1:0] head_end_o,
    output logic [   RL_INDEX_W-1:0] item_count_o,
    output logic [GRANT_COUNT_W-1:0] record_count_o,
    output logic                     overlap_o
);

  `include "elw_assert.svh"

  localparam int unsigned FIFO_DEPTH = RESERVE_FIFO_DEPTH;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SCAN_W = ENTRY_W + 1;
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned SLICES = 6;
  localparam entry_index_t LAST_ENTRY = entry_index_t'(PERIODIC_ENTRIES - 1);
  localparam logic [POS_W-1:0] FRAME_WORDS = POS_W'(WORDS_PER_FRAME);

  typedef enum logic [2:0] {
    RESERVE_IDLE,
    RESERVE_WALK,
    RESERVE_LIMIT,
    RESERVE_SCAN,
    RESERVE_GAPS,
    RESERVE_BUDGET,
    RESERVE_DONE
  } reserve_state_e;

  typedef struct packed {
    map_entry_t record;
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] stop;
  } item_t;

  // Entry on its way to the list. Fixed means it occurs and its ONU is active on the channel.
  typedef struct packed {
    entry_index_t index;
    periodic_entry_t entry;
    profile_t profile;
    logic fixed;
    logic blocked;
    logic fronthaul;
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] stop;
  } foot_t;

  reserve_state_e state_q;
  logic [PHASE_W-1:0] this_phase_q;
  logic [PHASE_W-1:0] next_phase_q;

  // Head of the next frame
  logic head_shadow_q;
  logic [POS_W-1:0] pre_shadow_q[NUM_PROFILES];
  entry_index_t expect_q;
  logic head_valid_q;
  logic head_last_q;
  logic head_use_q;
  logic [POS_W-1:0] head_offset_q;
  logic [POS_W-1:0] head_pre_q;
  logic head_start_valid_q;
  logic head_start_last_q;
  logic [POS_W-1:0] head_start_q;
  logic head_done_q;
  logic [POS_W-1:0] span_q;
  logic [POS_W-1:0] next_slice_start;
  logic [POS_W-1:0] limit_q;

  // Scan of the frame
  logic [SCAN_W-1:0] scan_addr_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic scan_issue;
  logic read_valid_q;
  entry_index_t read_index_q;
  logic entry_valid_q;
  entry_index_t entry_index_q;
  periodic_entry_t entry_q;
  onu_entry_t entry_onu_q;
  logic entry_blocked_q;
  logic entry_occurs;
  logic foot_valid_q;
  foot_t foot_q;
  logic [POS_W-1:0] foot_low_q;
  logic [POS_W-1:0] foot_high_q;
  logic meet_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Period and phase are settled two stages earlier
  foot_t meet_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic meet_hit_q;
  logic scan_finished;
  logic keep_fixed;
  logic keep_fronthaul;
  logic drop_fixed;
  logic suspend;
  map_entry_t meet_record;

  // Slices of T - 1, T and T + 1, shifted up by one frame so that no bound is negative
  logic [POS_W-1:0] lead_q[NUM_PROFILES];
  logic [POS_W-1:0] margin_frame_q;
  frame_slices_t slices[3];
  logic [POS_W-1:0] slice_low_q[SLICES];
  logic [POS_W-1:0] slice_high_q[SLICES];
  logic slice_hit;

  // Item and preload queues
  item_t item_push;
  logic item_ready;
  logic item_valid;
  logic item_pop;
  item_t item_head;
  logic [LEVEL_W-1:0] item_level;
  logic preload_push;
  logic preload_ready;
  logic [LEVEL_W-1:0] preload_level;
  fixed_preload_t preload_push_data;

  // Writer
  logic [POS_W-1:0] head_end;
  logic [POS_W-1:0] head_end_q;
  logic tail_pending_q;
  logic window_pending_q;
  logic [POS_W-1:0] window_start;
  logic [POS_W-1:0] window_end;
  map_entry_t window_record;
  logic write_tail;
  logic write_window;
  logic write_item;
  logic write_finish;
  logic [RL_INDEX_W-1:0] write_count_q;
  logic [GRANT_COUNT_W-1:0] record_count_q;
  item_t write_data;

  // Gap totals
  logic gaps_clear;
  logic gaps_done;
  logic gaps_overlap;
  logic [GAP_INDEX_W-1:0] gap_count;
  logic [POS_W-1:0] gap_words;
  logic [POS_W-1:0] gap_overhead;
  logic budget_valid_q;
  channel_budget_t budget_q;
  logic [GRANT_COUNT_W:0] slots_used;
  logic [GRANT_COUNT_W:0] slots_limit;
  logic done_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The budget needs only the gap totals, the gaps themselves are built again after the appends
  logic unused_gap_valid;
  logic [GAP_INDEX_W-1:0] unused_gap_index;
  logic [POS_W-1:0] unused_gap_start;
  logic [POS_W-1:0] unused_gap_length;
  /* verilator lint_on UNUSEDSIGNAL */

  // Test a frame against a used entry's period and phase
  function automatic logic occurs_in(input periodic_kind_e kind, input logic [PHASE_W-1:0] phase,
                                     input logic [PERIOD_LOG2_W-1:0] period_log2,
                                     input logic [PHASE_W-1:0] frame_low);
    logic [PHASE_W-1:0] mask;
    mask = ~({PHASE_W{1'b1}} << period_log2);
    return ((kind == PERIODIC_FIXED) || (kind == PERIODIC_FRONTHAUL)) &&
        (((phase ^ frame_low) & mask) == '0);
  endfunction

  // Step the builder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RESERVE_IDLE;
      this_phase_q <= '0;
      next_phase_q <= '0;
      head_shadow_q <= 1'b0;
      limit_q <= '0;
      done_q <= 1'b0;
      budget_valid_q <= 1'b0;
      budget_q <= '0;
    end else begin
      budget_valid_q <= 1'b0;
      unique case (state_q)
        RESERVE_IDLE: begin
        end
        RESERVE_WALK: begin
          if (head_done_q && slices_ready_i) begin
            state_q <= RESERVE_LIMIT;
          end
        end
        RESERVE_LIMIT: begin
          state_q <= RESERVE_SCAN;
          limit_q <= span_q;
        end
        RESERVE_SCAN: begin
          if (write_finish) begin
            state_q <= RESERVE_GAPS;
          end
        end
        RESERVE_GAPS: begin
          if (gaps_done) begin
            state_q <= RESERVE_BUDGET;
            budget_q.capacity <= (gap_words > gap_overhead) ?
                DEMAND_W'(gap_words - gap_overhead) : '0;
            budget_q.slots <= (slots_used < slots_limit) ? slots_limit - slots_used : '0;
          end
        end
        RESERVE_BUDGET: begin
          if (!preload_valid_o) begin
            state_q <= RESERVE_DONE;
            budget_valid_q <= 1'b1;
            done_q <= 1'b1;
          end
        end
        RESERVE_DONE: begin
        end
        default: begin
          state_q <= RESERVE_IDLE;
        end
      endcase

      if (abort_i) begin
        state_q <= RESERVE_IDLE;
        done_q <= 1'b0;
        budget_valid_q <= 1'b0;
      end
      if (start_i) begin
        state_q <= RESERVE_WALK;
        this_phase_q <= phase_i;
        next_phase_q <= phase_i + 1'b1;
        head_shadow_q <= head_shadow_i;
      end
    end
  end

  assign slots_used = (GRANT_COUNT_W + 1)'(record_count_q) + (GRANT_COUNT_W + 1)'(gap_count);

  // Keep one slot per gap but the last, which never splits, by raising the limit instead of
  // counting the gaps less one
  assign slots_limit = (gap_count != '0) ? (GRANT_COUNT_W + 1)'(MAX_GRANTS + 1) :
      (GRANT_COUNT_W + 1)'(MAX_GRANTS);

  // End the build at word 0 of T + 1 when T + 1 holds a slice. A window opening later in T + 1
  // still takes the spill room, since bursts of T there would push the opening frame's assured
  // service onto other queues at every window.
  assign next_slice_start = ((slices_next_i.tail_end != '0) || slices_next_i.open.valid) ?
      FRAME_WORDS : FRAME_WORDS + POS_W'(MAX_SPAN);

  // Take walk beats in order from entry 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      head_valid_q <= 1'b0;
      head_start_valid_q <= 1'b0;
      head_done_q <= 1'b0;
      span_q <= FRAME_WORDS + POS_W'(MAX_SPAN);
    end else begin
      head_valid_q <= (state_q == RESERVE_WALK) && walk_valid_i && walk_build_i &&
          (walk_index_i == expect_q) && !start_i && !abort_i;
      if ((state_q == RESERVE_WALK) && walk_valid_i && walk_build_i && (walk_index_i == expect_q)) begin
        expect_q <= expect_q + 1'b1;
      end

      // Keep the smallest head position, which may lie before word 48,600
      head_start_valid_q <= head_valid_q && !start_i && !abort_i;
      if (head_start_valid_q && head_start_last_q) begin
        head_done_q <= 1'b1;
      end
      if (head_start_valid_q && (head_start_q < span_q)) begin
        span_q <= head_start_q;
      end
      if ((state_q == RESERVE_WALK) && head_done_q && slices_ready_i &&
          (next_slice_start < span_q)) begin
        span_q <= next_slice_start;
      end

      if (start_i || abort_i) begin
        expect_q <= '0;
        head_done_q <= 1'b0;
        span_q <= FRAME_WORDS + POS_W'(MAX_SPAN);
      end
    end
  end

  // Cost the shadow profiles with the margin of the build
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      pre_shadow_q[p] <= margin_i + POS_W'(profile_shadow_i[p].guard) +
          POS_W'(profile_shadow_i[p].preamble) + POS_W'(profile_shadow_i[p].delimiter);
    end
  end

  // Take each head footprint with the tables of the bank it came from
  always_ff @(posedge clk_i) begin
    head_last_q <= (walk_index_i == LAST_ENTRY);
    head_use_q <= occurs_in(
        walk_entry_i.kind, walk_entry_i.phase, walk_entry_i.period_log2, next_phase_q
    );
    head_offset_q <= FRAME_WORDS + POS_W'(walk_entry_i.offset);
    head_pre_q <= head_shadow_q ? pre_shadow_q[onu_shadow_i[walk_entry_i.onu].profile] :
        pre_i[onu_active_i[walk_entry_i.onu].profile];
    head_start_last_q <= head_last_q;
    head_start_q <= !head_use_q ? FRAME_WORDS + POS_W'(MAX_SPAN) : head_offset_q - head_pre_q;
  end

  // Issue scan reads while both queues have room for everything in flight
  assign scan_issue = (state_q == RESERVE_SCAN) && (scan_addr_q < SCAN_W'(PERIODIC_ENTRIES)) &&
      ((LEVEL_W + 1)'(item_level) + (LEVEL_W + 1)'(inflight_q) < (LEVEL_W + 1)'(FIFO_DEPTH)) &&
      ((LEVEL_W + 1)'(preload_level) + (LEVEL_W + 1)'(inflight_q) < (LEVEL_W + 1)'(FIFO_DEPTH));
  assign scan_finished = (scan_addr_q == SCAN_W'(PERIODIC_ENTRIES)) && (inflight_q == '0);
  assign active_req_o = scan_issue;
  assign active_addr_o = entry_index_t'(scan_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_addr_q <= '0;
      inflight_q <= '0;
      read_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
      foot_valid_q <= 1'b0;
      meet_valid_q <= 1'b0;
    end else if (start_i || abort_i) begin
      scan_addr_q <= '0;
      inflight_q <= '0;
      read_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
      foot_valid_q <= 1'b0;
      meet_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= scan_issue;
      entry_valid_q <= read_valid_q;
      foot_valid_q  <= entry_valid_q;
      meet_valid_q  <= foot_valid_q;
      if (scan_issue) begin
        scan_addr_q <= scan_addr_q + 1'b1;
      end
      inflight_q <= inflight_q + INFLIGHT_W'(scan_issue) - INFLIGHT_W'(meet_valid_q);
    end
  end

  // Look up the entry's ONU
  always_ff @(posedge clk_i) begin
    read_index_q <= entry_index_t'(scan_addr_q);
    entry_index_q <= read_index_q;
    entry_q <= active_rdata_i;
    entry_onu_q <= onu_active_i[active_rdata_i.onu];
    entry_blocked_q <= blocked_onus_i[active_rdata_i.onu];
  end

  // Register the shifted footprint costs of each profile
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      lead_q[p] <= FRAME_WORDS - pre_i[p];
    end
    margin_frame_q <= margin_i + FRAME_WORDS;
  end

  // Work out the footprint, starts below zero counting as zero
  assign entry_occurs = occurs_in(entry_q.kind, entry_q.phase, entry_q.period_log2, this_phase_q);

  always_ff @(posedge clk_i) begin
    foot_q.index <= entry_index_q;
    foot_q.entry <= entry_q;
    foot_q.profile <= entry_onu_q.profile;
    foot_q.fixed <= entry_occurs && (entry_q.kind == PERIODIC_FIXED) && entry_onu_q.active &&
        entry_onu_q.channels[CHANNEL];
    foot_q.blocked <= entry_blocked_q;
    foot_q.fronthaul <= entry_occurs && (entry_q.kind == PERIODIC_FRONTHAUL);
    foot_q.start <= (POS_W'(entry_q.offset) > pre_i[entry_onu_q.profile]) ?
        POS_W'(entry_q.offset) - pre_i[entry_onu_q.profile] : '0;
    foot_q.stop <= POS_W'(entry_q.offset) + POS_W'(entry_q.length) + margin_i;
    foot_low_q <= POS_W'(entry_q.offset) + lead_q[entry_onu_q.profile];
    foot_high_q <= POS_W'(entry_q.offset) + POS_W'(entry_q.length) + margin_frame_q;
  end

  // Place the six slices one frame up, an absent slice as the empty range at 0
  assign slices = '{slices_prev_i, slices_this_i, slices_next_i};

  always_ff @(posedge clk_i) begin
    for (int f = 0; f < 3; f++) begin
      slice_low_q[2*f]  <= '0;
      slice_high_q[2*f] <= '0;
      if (slices[f].tail_end != '0) begin
        slice_low_q[2*f]  <= POS_W'(f * WORDS_PER_FRAME);
        slice_high_q[2*f] <= POS_W'(f * WORDS_PER_FRAME) + POS_W'(slices[f].tail_end);
      end
      slice_low_q[2*f+1]  <= '0;
      slice_high_q[2*f+1] <= '0;
      if (slices[f].open.valid) begin
        slice_low_q[2*f+1]  <= POS_W'(f * WORDS_PER_FRAME) + POS_W'(slices[f].open.start);
        slice_high_q[2*f+1] <= POS_W'(f * WORDS_PER_FRAME) + POS_W'(slices[f].open_end);
      end
    end
  end

  // Compare the footprint with every slice in a stage of its own. A slice of T - 1 can only meet
  // a footprint that starts below 0, and one of T + 1 only a footprint that ends above 48,600.
  always_comb begin
    slice_hit = 1'b0;
    for (int k = 0; k < SLICES; k++) begin
      slice_hit = slice_hit || ((slice_low_q[k] < foot_high_q) && (foot_low_q < slice_high_q[k]));
    end
  end

  always_ff @(posedge clk_i) begin
    meet_q <= foot_q;
    meet_hit_q <= slice_hit;
  end

  // Keep, drop or suspend the entry
  assign keep_fixed = meet_valid_q && meet_q.fixed && !meet_q.blocked && !meet_hit_q;
  assign drop_fixed = meet_valid_q && meet_q.fixed && meet_q.blocked;
  assign keep_fronthaul = meet_valid_q && meet_q.fronthaul && !meet_hit_q;
  assign suspend = meet_valid_q && meet_hit_q &&
      ((meet_q.fixed && !meet_q.blocked) || meet_q.fronthaul);

  always_comb begin
    meet_record = '0;
    meet_record.placeholder = meet_q.fronthaul;
    meet_record.entry = meet_q.fronthaul ? meet_q.index : '0;
    meet_record.grant.rec_type = MAP_GRANT;
    meet_record.grant.queue = meet_q.entry.queue;
    meet_record.grant.onu = meet_q.entry.onu;
    meet_record.grant.start_word = meet_q.entry.offset;
    meet_record.grant.length = meet_q.entry.length;
    meet_record.grant.profile = meet_q.profile;
    meet_record.grant.flags.fixed = meet_q.fixed;
    meet_record.grant.flags.fronthaul = meet_q.fronthaul;
    meet_record.grant.flags.first = 1'b1;
  end

  assign item_push = '{record: meet_record, start: meet_q.start, stop: meet_q.stop};
  assign preload_push = keep_fixed;
  assign preload_push_data = '{queue: meet_q.entry.queue, words: meet_q.entry.length};
  assign drop_valid_o = drop_fixed;
  assign suspend_valid_o = suspend;
  assign event_queue_o = meet_q.entry.queue;

  elw_fifo_sync #(
      .WIDTH($bits(item_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_item_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(keep_fixed || keep_fronthaul),
      .wr_ready_o(item_ready),
      .wr_data_i (item_push),
      .rd_valid_o(item_valid),
      .rd_ready_i(item_pop),
      .rd_data_o (item_head),
      .level_o   (item_level)
  );

  elw_fifo_sync #(
      .WIDTH($bits(fixed_preload_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_preload_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(preload_push),
      .wr_ready_o(preload_ready),
      .wr_data_i (preload_push_data),
      .rd_valid_o(preload_valid_o),
      .rd_ready_i(preload_ready_i),
      .rd_data_o (preload_o),
      .level_o   (preload_level)
  );

  // Send the whole window length with the opening slice, which alone is reserved in T
  assign window_start = POS_W'(slices_this_i.open.start);
  assign window_end   = POS_W'(slices_this_i.open_end);

  always_comb begin
    window_record = '0;
    window_record.grant.rec_type = MAP_GRANT;
    window_record.grant.onu = slices_this_i.open.onu;
    window_record.grant.start_word = slices_this_i.open.start;
    window_record.grant.length = slices_this_i.open.length[LEN_W-1:0];
    window_record.grant.length_high = slices_this_i.open.length[WINDOW_LEN_W-1:LEN_W];
    window_record.grant.profile = onu_active_i[slices_this_i.open.onu].profile;
    window_record.grant.flags.ranging = 1'b1;
    window_record.grant.flags.discovery = slices_this_i.open.discovery;
    window_record.grant.flags.first = 1'b1;
  end

  // Reserve the carried tail and the tail slice of T as one item from word 0
  assign head_end = (POS_W'(slices_this_i.tail_end) > tail_length_i) ?
      POS_W'(slices_this_i.tail_end) : tail_length_i;

  // Write the head first, then the window before the first entry that does not start earlier

  assign write_tail = (state_q == RESERVE_SCAN) && tail_pending_q;
  assign write_window = (state_q == RESERVE_SCAN) && !tail_pending_q && window_pending_q &&
      (item_valid ? (window_start <= item_head.start) : scan_finished);
  assign write_item = (state_q == RESERVE_SCAN) && !tail_pending_q && !write_window && item_valid;
  assign write_finish = (state_q == RESERVE_SCAN) && !tail_pending_q && !window_pending_q &&
      !item_valid && scan_finished;
  assign item_pop = write_item;

  always_comb begin
    write_data = item_head;
    if (write_tail) begin
      write_data = '{record: '0, start: '0, stop: head_end_q};
    end else if (write_window) begin
      write_data = '{record: window_record, start: window_start, stop: window_end};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_end_q <= '0;
      tail_pending_q <= 1'b0;
      window_pending_q <= 1'b0;
      write_count_q <= '0;
      record_count_q <= '0;
    end else begin
      if (state_q == RESERVE_LIMIT) begin
        head_end_q <= head_end;
        tail_pending_q <= (head_end != '0);
        window_pending_q <= slices_this_i.open.valid;
      end
      if (write_tail) begin
        tail_pending_q <= 1'b0;
      end
      if (write_window) begin
        window_pending_q <= 1'b0;
      end
      if (write_tail || write_window || write_item) begin
        write_count_q <= write_count_q + 1'b1;
      end
      if (write_window || write_item) begin
        record_count_q <= record_count_q + 1'b1;
      end
      if (start_i || abort_i) begin
        tail_pending_q <= 1'b0;
        window_pending_q <= 1'b0;
        write_count_q <= '0;
        record_count_q <= '0;
      end
    end
  end

  assign rl_write_o = write_tail || write_window || write_item;
  assign rl_write_addr_o = write_count_q;
  assign rl_record_o = write_data.record;
  assign rl_start_o = write_data.start;
  assign rl_end_o = write_data.stop;

  // Total the gaps for the budget
  assign gaps_clear = start_i || abort_i;

  elw_plc_gaps u_gaps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (gaps_clear),
      .limit_i     (limit_q),
      .ovh_max_i   (ovh_max_i),
      .item_valid_i(rl_write_o),
      .item_start_i(write_data.start),
      .item_end_i  (write_data.stop),
      .finish_i    (write_finish),
      .gap_valid_o (unused_gap_valid),
      .gap_index_o (unused_gap_index),
      .gap_start_o (unused_gap_start),
      .gap_length_o(unused_gap_length),
      .count_o     (gap_count),
      .words_o     (gap_words),
      .overhead_o  (gap_overhead),
      .overlap_o   (gaps_overlap),
      .done_o      (gaps_done)
  );

  assign budget_valid_o = budget_valid_q;
  assign budget_o = budget_q;
  assign done_o = done_q;
  assign limit_o = limit_q;
  assign head_end_o = head_end_q;
  assign item_count_o = write_count_q;
  assign record_count_o = record_count_q;
  assign overlap_o = gaps_overlap;

  // Builder checks. A new start flushes both queues, and the push in that cycle is dropped.
  `ELW_ASSERT(item_room, clk_i, rst_ni,
              (keep_fixed || keep_fronthaul) && !start_i && !abort_i |-> item_ready)
  `ELW_ASSERT(preload_room, clk_i, rst_ni, preload_push && !start_i && !abort_i |-> preload_ready)
  `ELW_ASSERT_F(list_bound, clk_i, rst_ni, write_count_q <= RL_INDEX_W'(RL_DEPTH))
  `ELW_ASSERT_F(span_bound, clk_i, rst_ni, span_q <= FRAME_WORDS + POS_W'(MAX_SPAN))
  `ELW_ASSERT(
      preload_held, clk_i, rst_ni,
      preload_valid_o && !preload_ready_i && !start_i && !abort_i |=> preload_valid_o && $stable
      (preload_o))
  `ELW_ASSERT(budget_pulse, clk_i, rst_ni, budget_valid_o |=> !budget_valid_o)

endmodule
