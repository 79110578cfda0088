// Fronthaul match and region tables

module elw_cts_regions
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned SLOT_W       = $clog2(FH_QUEUES),
    localparam int unsigned REGION_W     = $clog2(FH_REGIONS_PER_QUEUE)
) (
    input logic clk_i,
    input logic rst_ni,

    // Active fronthaul entries after a commit swap
    input logic      [NUM_CHANNELS-1:0] fh_entry_valid_i,
    input fh_entry_t                    fh_entry_i      [NUM_CHANNELS],

    // Commit steps
    output logic stream_done_o,
    input  logic commit_active_i,
    input  logic match_start_i,
    output logic match_done_o,
    input  logic retire_apply_i,
    input  logic install_start_i,
    output logic install_done_o,
    input  logic capture_clear_i,

    // Table views
    output logic   [           FH_QUEUES-1:0] slot_valid_o,
    output queue_t                            slot_queue_o      [   FH_QUEUES],
    output logic   [           FH_QUEUES-1:0] slot_known_o,
    output logic   [FH_REGIONS_PER_QUEUE-1:0] region_valid_o    [NUM_CHANNELS][FH_QUEUES],
    output logic   [FH_REGIONS_PER_QUEUE-1:0] retire_mask_o     [NUM_CHANNELS][FH_QUEUES],
    input  logic   [           FH_QUEUES-1:0] outstanding_zero_i,
    output logic                              slot_reset_o,
    output logic   [              SLOT_W-1:0] slot_reset_index_o,
    output queue_t                            slot_reset_queue_o,

    // Region descriptors for the booking store and the blocking passes
    input  logic                      desc_read_i,
    input  logic         [SLOT_W-1:0] desc_slot_i,
    output region_desc_t              desc_o     [NUM_CHANNELS][FH_REGIONS_PER_QUEUE],

    // First frame of each channel built from the newest tables, and whether
    // frames before it may still refer to the saved entry map
    input logic   [NUM_CHANNELS-1:0] previous_used_i,
    input frame_t                    boundary_i     [NUM_CHANNELS],

    // Periodic entry index to region, from the tables the frame was built with
    input  entry_index_t                    lookup_entry_i [NUM_CHANNELS],
    input  frame_t                          lookup_frame_i [NUM_CHANNELS],
    output logic         [NUM_CHANNELS-1:0] lookup_valid_o,
    output logic         [      SLOT_W-1:0] lookup_slot_o  [NUM_CHANNELS],
    output logic         [    REGION_W-1:0] lookup_region_o[NUM_CHANNELS],
    input  entry_index_t                    lost_entry_i   [NUM_CHANNELS],
    input  frame_t                          lost_frame_i   [NUM_CHANNELS],
    output logic         [NUM_CHANNELS-1:0] lost_valid_o,
    output logic         [      SLOT_W-1:0] lost_slot_o    [NUM_CHANNELS],
    output logic         [    REGION_W-1:0] lost_region_o  [NUM_CHANNELS]
);

  `include "elw_assert.svh"

  localparam int unsigned SLOTS = FH_QUEUES;
  localparam int unsigned REGIONS = FH_REGIONS_PER_QUEUE;
  localparam int unsigned BUFFER_W = ENTRY_W + $bits(periodic_entry_t) + HEAD_W;
  localparam int unsigned POSITION_W = $clog2(PERIODIC_ENTRIES);
  localparam int unsigned COUNT_W = $clog2(PERIODIC_ENTRIES + 1);
  localparam int unsigned CHANNEL_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  typedef enum logic [1:0] {
    PASS_IDLE    = 2'd0,
    PASS_MATCH   = 2'd1,
    PASS_INSTALL = 2'd2
  } pass_e;

  typedef struct packed {
    entry_index_t      index;
    periodic_entry_t   entry;
    logic [HEAD_W-1:0] head;
  } buffered_t;

  // Table state
  logic [SLOTS-1:0] slot_valid_q;
  queue_t slot_queue_q[SLOTS];
  logic [REGIONS-1:0] region_valid_q[NUM_CHANNELS][SLOTS];
  logic [REGIONS-1:0] kept_q[NUM_CHANNELS][SLOTS];
  logic [SLOTS-1:0] known;
  logic [PERIODIC_ENTRIES-1:0] reverse_valid_q[NUM_CHANNELS];
  logic [SLOT_W-1:0] reverse_slot_q[NUM_CHANNELS][PERIODIC_ENTRIES];
  logic [REGION_W-1:0] reverse_region_q[NUM_CHANNELS][PERIODIC_ENTRIES];
  logic [PERIODIC_ENTRIES-1:0] matched_q[NUM_CHANNELS];
  logic [PERIODIC_ENTRIES-1:0] previous_valid_q[NUM_CHANNELS];
  logic [SLOT_W-1:0] previous_slot_q[NUM_CHANNELS][PERIODIC_ENTRIES];
  logic [REGION_W-1:0] previous_region_q[NUM_CHANNELS][PERIODIC_ENTRIES];
  logic [NUM_CHANNELS-1:0] lookup_previous;
  logic [NUM_CHANNELS-1:0] lost_previous;

  // Captured stream
  logic [COUNT_W-1:0] count_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] done_q;
  buffered_t buffer_rdata[NUM_CHANNELS];

  // Passes over the captured entries
  pass_e pass_q;
  logic [CHANNEL_W-1:0] read_channel_q;
  logic [COUNT_W-1:0] read_position_q;
  logic reads_done_q;
  logic read_left;
  logic read_issue;
  logic fetch_valid_q;
  logic [CHANNEL_W-1:0] fetch_channel_q;
  logic [POSITION_W-1:0] fetch_position_q;
  buffered_t fetched;
  logic fetched_matched;
  logic [SLOTS-1:0] fetched_hit;
  logic free_found;
  logic [SLOT_W-1:0] free_slot;
  logic idle_found;
  logic [SLOT_W-1:0] idle_slot;
  logic settled_found;
  logic [SLOT_W-1:0] settled_slot;
  logic spare_found;
  logic [SLOT_W-1:0] spare_slot;
  logic resolve_valid_q;
  logic [CHANNEL_W-1:0] resolve_channel_q;
  logic [POSITION_W-1:0] resolve_position_q;
  buffered_t resolve_entry_q;
  logic resolve_matched_q;
  logic [SLOTS-1:0] resolve_hit_q;
  logic resolve_spare_found_q;
  logic [SLOT_W-1:0] resolve_spare_slot_q;
  logic resolve_found;
  logic [SLOT_W-1:0] resolve_slot;
  logic check_valid_q;
  logic [CHANNEL_W-1:0] check_channel_q;
  logic [POSITION_W-1:0] check_position_q;
  buffered_t check_entry_q;
  logic check_found_q;
  logic [SLOT_W-1:0] check_slot_q;

  // Install decisions
  logic [SLOTS-1:0] free_slots;
  logic [SLOTS-1:0] idle_slots;
  logic [SLOTS-1:0] settled_slots;
  logic install_slot_found;
  logic install_slot_new;
  logic [SLOT_W-1:0] install_slot;
  logic install_region_found;
  logic [REGION_W-1:0] install_region;
  logic install_write;

  // Match decision
  logic match_found;
  logic [REGION_W-1:0] match_region;
  logic keep_write;

  // Descriptor RAM ports
  logic desc_read;
  logic [SLOT_W-1:0] desc_read_slot;
  region_desc_t desc_rdata[NUM_CHANNELS][REGIONS];
  logic [SLOT_W-1:0] desc_write_slot;
  region_desc_t desc_wdata;

  // Keep the placement fields of an entry and its head
  /* verilator lint_off UNUSEDSIGNAL */
  // The index, kind, queue and reserved bits are not part of a descriptor
  function automatic region_desc_t region_of(input buffered_t buffered);
    region_desc_t region;

    region.onu = buffered.entry.onu;
    region.period_log2 = buffered.entry.period_log2;
    region.phase = buffered.entry.phase;
    region.head = buffered.head;
    region.offset = buffered.entry.offset;
    region.length = buffered.entry.length;
    return region;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Report slots that still hold a region on any channel
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      known[s] = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        known[s] = known[s] || (region_valid_q[c][s] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream capture
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_capture

    logic write;
    logic buffer_read;

    assign write = fh_entry_valid_i[c] && !done_q[c] &&
        (fh_entry_i[c].entry.kind == PERIODIC_FRONTHAUL) &&
        (count_q[c] < COUNT_W'(PERIODIC_ENTRIES));
    assign buffer_read = read_issue && (read_channel_q == CHANNEL_W'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
        done_q[c]  <= 1'b0;
      end else if (capture_clear_i) begin
        count_q[c] <= '0;
        done_q[c]  <= 1'b0;
      end else begin
        if (write) begin
          count_q[c] <= count_q[c] + 1'b1;
        end
        if (fh_entry_valid_i[c] && fh_entry_i[c].last) begin
          done_q[c] <= 1'b1;
        end
      end
    end

    elw_ram_1r1w #(
        .WIDTH(BUFFER_W),
        .DEPTH(PERIODIC_ENTRIES)
    ) u_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (buffer_read),
        .raddr_i(read_position_q[POSITION_W-1:0]),
        .rdata_o(buffer_rdata[c]),
        .write_i(write),
        .waddr_i(count_q[c][POSITION_W-1:0]),
        .wdata_i({fh_entry_i[c].index, fh_entry_i[c].entry, fh_entry_i[c].head})
    );

    `ELW_ASSERT(no_stream_while_held, clk_i, rst_ni, fh_entry_valid_i[c] |-> !done_q[c])
  end

  assign stream_done_o = &done_q;

  // ---------------------------------------------------------------------------
  // Buffer reads for both passes
  // ---------------------------------------------------------------------------

  // An install read waits a cycle after the previous one, so that its slot
  // search sees the slot and region taken by the entry before it.
  assign read_left = (pass_q != PASS_IDLE) && !reads_done_q &&
      (read_position_q < count_q[read_channel_q]);
  assign read_issue = read_left && !((pass_q == PASS_INSTALL) && fetch_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= PASS_IDLE;
      read_channel_q <= '0;
      read_position_q <= '0;
      reads_done_q <= 1'b0;
      fetch_valid_q <= 1'b0;
      resolve_valid_q <= 1'b0;
      check_valid_q <= 1'b0;
    end else begin
      fetch_valid_q   <= read_issue;
      resolve_valid_q <= fetch_valid_q;
      check_valid_q   <= resolve_valid_q && (pass_q == PASS_MATCH);

      if (match_start_i || install_start_i) begin
        pass_q <= match_start_i ? PASS_MATCH : PASS_INSTALL;
        read_channel_q <= '0;
        read_position_q <= '0;
        reads_done_q <= 1'b0;
      end else if (pass_q != PASS_IDLE) begin
        if (read_issue) begin
          read_position_q <= read_position_q + 1'b1;
        end else if (!reads_done_q && !read_left) begin
          if (32'(read_channel_q) == NUM_CHANNELS - 1) begin
            reads_done_q <= 1'b1;
          end else begin
            read_channel_q  <= read_channel_q + 1'b1;
            read_position_q <= '0;
          end
        end else if (!fetch_valid_q && !resolve_valid_q && !check_valid_q) begin
          pass_q <= PASS_IDLE;
        end
      end
    end
  end

  assign match_done_o = (pass_q == PASS_MATCH) && reads_done_q && !fetch_valid_q &&
      !resolve_valid_q && !check_valid_q;
  assign install_done_o = (pass_q == PASS_INSTALL) && reads_done_q && !fetch_valid_q &&
      !resolve_valid_q;

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      fetch_channel_q  <= read_channel_q;
      fetch_position_q <= read_position_q[POSITION_W-1:0];
    end
  end

  // Select the entry read for the current channel and find its queue's slot
  always_comb begin
    fetched = buffer_rdata[0];
    fetched_matched = matched_q[0][fetch_position_q];
    for (int c = 1; c < NUM_CHANNELS; c++) begin
      if (fetch_channel_q == CHANNEL_W'(c)) begin
        fetched = buffer_rdata[c];
        fetched_matched = matched_q[c][fetch_position_q];
      end
    end

    for (int s = 0; s < SLOTS; s++) begin
      fetched_hit[s] = slot_valid_q[s] && (slot_queue_q[s] == fetched.entry.queue);
    end
  end

  // Find the slot a new queue would take, the lowest free slot, then the
  // lowest idle slot with nothing left to debit, then the lowest idle one
  elw_cts_first #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_free (
      .bits_i (free_slots),
      .found_o(free_found),
      .index_o(free_slot)
  );

  elw_cts_first #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_idle (
      .bits_i (idle_slots),
      .found_o(idle_found),
      .index_o(idle_slot)
  );

  elw_cts_first #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_settled (
      .bits_i (settled_slots),
      .found_o(settled_found),
      .index_o(settled_slot)
  );

  assign spare_found = free_found || idle_found;
  assign spare_slot  = free_found ? free_slot : settled_found ? settled_slot : idle_slot;

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      resolve_channel_q <= fetch_channel_q;
      resolve_position_q <= fetch_position_q;
      resolve_entry_q <= fetched;
      resolve_matched_q <= fetched_matched;
      resolve_hit_q <= fetched_hit;
      resolve_spare_found_q <= spare_found;
      resolve_spare_slot_q <= spare_slot;
    end
  end

  // Encode the slot of the entry's queue. A queue holds at most one slot, so
  // the hits are one-hot and an OR of the indices needs no priority chain.
  always_comb begin
    resolve_found = resolve_hit_q != '0;
    resolve_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      resolve_slot = resolve_slot | (resolve_hit_q[s] ? SLOT_W'(s) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Keep every region that the new table holds unchanged
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (resolve_valid_q) begin
      check_channel_q <= resolve_channel_q;
      check_position_q <= resolve_position_q;
      check_entry_q <= resolve_entry_q;
      check_found_q <= resolve_found;
      check_slot_q <= resolve_slot;
    end
  end

  // Compare the placement fields, with the phase taken modulo the period
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // A kept region takes the new head, so the old one is not compared
    region_desc_t old;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PHASE_W-1:0] mask;

    match_found = 1'b0;
    match_region = '0;
    mask = PHASE_W'((1 << check_entry_q.entry.period_log2) - 1);
    for (int r = 0; r < REGIONS; r++) begin
      old = desc_rdata[0][r];
      for (int c = 1; c < NUM_CHANNELS; c++) begin
        if (check_channel_q == CHANNEL_W'(c)) begin
          old = desc_rdata[c][r];
        end
      end
      if (check_found_q && region_valid_q[check_channel_q][check_slot_q][r] &&
          !kept_q[check_channel_q][check_slot_q][r] && !match_found &&
          (old.onu == check_entry_q.entry.onu) && (old.offset == check_entry_q.entry.offset) &&
          (old.length == check_entry_q.entry.length) &&
          (old.period_log2 == check_entry_q.entry.period_log2) &&
          ((old.phase & mask) == (check_entry_q.entry.phase & mask))) begin
        match_found  = 1'b1;
        match_region = REGION_W'(r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Place the new regions
  // ---------------------------------------------------------------------------

  // Prefer an idle slot with nothing left to debit, because a queue removed
  // by a commit still owes the sealed words of the frames before E. Taking
  // a slot that still owes them resets its credit and loses those words.
  assign free_slots = ~slot_valid_q;
  assign idle_slots = slot_valid_q & ~known;
  assign settled_slots = idle_slots & outstanding_zero_i;

  always_comb begin
    install_slot_found = resolve_found || resolve_spare_found_q;
    install_slot_new = !resolve_found && resolve_spare_found_q;
    install_slot = resolve_found ? resolve_slot : resolve_spare_slot_q;

    install_region_found = 1'b0;
    install_region = '0;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (!region_valid_q[resolve_channel_q][install_slot][r] || install_slot_new) begin
        install_region_found = 1'b1;
        install_region = REGION_W'(r);
      end
    end
  end

  assign install_write = (pass_q == PASS_INSTALL) && resolve_valid_q && !resolve_matched_q &&
      install_slot_found && install_region_found;

  // ---------------------------------------------------------------------------
  // Table updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_queue_q[s] <= '0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        reverse_valid_q[c] <= '0;
        previous_valid_q[c] <= '0;
        matched_q[c] <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          region_valid_q[c][s] <= '0;
          kept_q[c][s] <= '0;
        end
      end
      slot_reset_o <= 1'b0;
      slot_reset_index_o <= '0;
      slot_reset_queue_o <= '0;
    end else begin
      slot_reset_o <= 1'b0;

      // Start the match pass from nothing kept, and keep the old index map
      // for the sealed frames that still refer to it
      if (match_start_i) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          previous_valid_q[c] <= reverse_valid_q[c];
          reverse_valid_q[c] <= '0;
          matched_q[c] <= '0;
          for (int s = 0; s < SLOTS; s++) begin
            kept_q[c][s] <= '0;
          end
        end
      end

      // Keep a matched region and point its new entry index at it
      if (check_valid_q && match_found) begin
        kept_q[check_channel_q][check_slot_q][match_region] <= 1'b1;
        matched_q[check_channel_q][check_position_q] <= 1'b1;
        reverse_valid_q[check_channel_q][check_entry_q.index] <= 1'b1;
        reverse_slot_q[check_channel_q][check_entry_q.index] <= check_slot_q;
        reverse_region_q[check_channel_q][check_entry_q.index] <= match_region;
      end

      // Drop every region that was not kept
      if (retire_apply_i) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int s = 0; s < SLOTS; s++) begin
            region_valid_q[c][s] <= region_valid_q[c][s] & kept_q[c][s];
          end
        end
      end

      // Install a new region, taking a slot when its queue has none
      if (install_write) begin
        if (install_slot_new) begin
          slot_valid_q[install_slot] <= 1'b1;
          slot_queue_q[install_slot] <= resolve_entry_q.entry.queue;
          slot_reset_o <= 1'b1;
          slot_reset_index_o <= install_slot;
          slot_reset_queue_o <= slot_queue_q[install_slot];
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            region_valid_q[c][install_slot] <= '0;
          end
        end
        region_valid_q[resolve_channel_q][install_slot][install_region] <= 1'b1;
        reverse_valid_q[resolve_channel_q][resolve_entry_q.index] <= 1'b1;
        reverse_slot_q[resolve_channel_q][resolve_entry_q.index] <= install_slot;
        reverse_region_q[resolve_channel_q][resolve_entry_q.index] <= install_region;
      end

      // Free a slot once it has no region and nothing left to debit
      if (!commit_active_i) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_valid_q[s] && !known[s] && outstanding_zero_i[s]) begin
            slot_valid_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor RAMs, one per channel and region slot
  // ---------------------------------------------------------------------------

  assign desc_read = (pass_q == PASS_MATCH) ? resolve_valid_q : desc_read_i;
  assign desc_read_slot = (pass_q == PASS_MATCH) ? resolve_slot : desc_slot_i;

  // Write a new region, or the head of a kept one, which a profile commit may change
  assign keep_write = check_valid_q && match_found;
  assign desc_write_slot = keep_write ? check_slot_q : install_slot;
  assign desc_wdata = keep_write ? region_of(check_entry_q) : region_of(resolve_entry_q);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_desc
    for (genvar r = 0; r < REGIONS; r++) begin : g_region
      elw_ram_1r1w #(
          .WIDTH    ($bits(region_desc_t)),
          .DEPTH    (SLOTS),
          .ON_MACROS(1'b1)
      ) u_desc (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .read_i(desc_read),
          .raddr_i(desc_read_slot),
          .rdata_o(desc_rdata[c][r]),
          .write_i((install_write && (resolve_channel_q == CHANNEL_W'(c)) &&
                    (install_region == REGION_W'(r))) ||
                   (keep_write && (check_channel_q == CHANNEL_W'(c)) &&
                    (match_region == REGION_W'(r)))),
          .waddr_i(desc_write_slot),
          .wdata_i(desc_wdata)
      );
    end
  end

  assign desc_o = desc_rdata;

  // ---------------------------------------------------------------------------
  // Views
  // ---------------------------------------------------------------------------

  assign slot_valid_o = slot_valid_q;
  assign slot_queue_o = slot_queue_q;
  assign slot_known_o = known;
  assign region_valid_o = region_valid_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        retire_mask_o[c][s] = region_valid_q[c][s] & ~kept_q[c][s];
      end
      if (lookup_previous[c]) begin
        lookup_valid_o[c]  = previous_valid_q[c][lookup_entry_i[c]];
        lookup_slot_o[c]   = previous_slot_q[c][lookup_entry_i[c]];
        lookup_region_o[c] = previous_region_q[c][lookup_entry_i[c]];
      end else begin
        lookup_valid_o[c]  = reverse_valid_q[c][lookup_entry_i[c]];
        lookup_slot_o[c]   = reverse_slot_q[c][lookup_entry_i[c]];
        lookup_region_o[c] = reverse_region_q[c][lookup_entry_i[c]];
      end
      if (lost_previous[c]) begin
        lost_valid_o[c]  = previous_valid_q[c][lost_entry_i[c]];
        lost_slot_o[c]   = previous_slot_q[c][lost_entry_i[c]];
        lost_region_o[c] = previous_region_q[c][lost_entry_i[c]];
      end else begin
        lost_valid_o[c]  = reverse_valid_q[c][lost_entry_i[c]];
        lost_slot_o[c]   = reverse_slot_q[c][lost_entry_i[c]];
        lost_region_o[c] = reverse_region_q[c][lost_entry_i[c]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Old index map for the frames before the boundary
  // ---------------------------------------------------------------------------

  // Compare the low 16 frame bits serially, which keeps the lookup path
  // close to the index decode. The sequencer keeps the saved map in use only
  // until its base lies MAX_LEAD frames past the boundary, so a reference
  // then lies a few frames from the boundary, well inside the short range.
  always_comb begin
    rframe_t lookup_distance;
    rframe_t lost_distance;

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lookup_distance = lookup_frame_i[c][RFRAME_W-1:0] - boundary_i[c][RFRAME_W-1:0];
      lost_distance = lost_frame_i[c][RFRAME_W-1:0] - boundary_i[c][RFRAME_W-1:0];
      lookup_previous[c] = previous_used_i[c] && lookup_distance[RFRAME_W-1];
      lost_previous[c] = previous_used_i[c] && lost_distance[RFRAME_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (match_start_i) begin
      previous_slot_q   <= reverse_slot_q;
      previous_region_q <= reverse_region_q;
    end
  end

  `ELW_ASSERT_F(slot_hits_one_hot, clk_i, rst_ni, !resolve_valid_q || $onehot0(resolve_hit_q))
  `ELW_ASSERT_F(passes_apart, clk_i, rst_ni, !(match_start_i && install_start_i))
  `ELW_ASSERT(pass_when_idle, clk_i, rst_ni,
              (match_start_i || install_start_i) |-> (pass_q == PASS_IDLE))
  `ELW_ASSERT_F(retire_after_match, clk_i, rst_ni, !(retire_apply_i && (pass_q != PASS_IDLE)))
  `ELW_ASSERT_F(one_desc_write, clk_i, rst_ni, !(keep_write && install_write))

endmodule
