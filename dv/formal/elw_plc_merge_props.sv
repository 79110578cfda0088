// Map merge properties

module elw_plc_merge_props
  import elw_pkg::*;
#(
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS),
    localparam int unsigned FIFO_DEPTH = 4,
    localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned PTR_W = $clog2(FIFO_DEPTH),
    localparam int unsigned ENTRY_BITS = $bits(map_entry_t),
    localparam int unsigned GRANT_BITS = $bits(map_grant_t),
    localparam int unsigned ITEM_BITS = ENTRY_BITS + 1 + SWEEP_INDEX_W + GRANT_COUNT_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                  start_i,
    input logic                  abort_i,
    input logic [RL_INDEX_W-1:0] item_count_i,

    // Reserved list and sweep buffer reads
    input logic                             rl_read_o,
    input map_entry_t                       rl_record_i,
    input logic                             rl_appended_i,
    input logic         [GRANT_COUNT_W-1:0] rl_count_i,
    input logic                             sweep_read_o,
    input sweep_grant_t                     sweep_rdata_i,

    // Cursor records
    input logic       dyn_valid_i,
    input logic       dyn_ready_o,
    input map_grant_t dyn_i,
    input logic       dyn_done_i,

    // Map buffer
    input logic       build_valid_o,
    input logic       build_ready_i,
    input map_entry_t build_o,
    input logic       build_last_o,

    // Merge state, read only by the invariants
    input logic                         running_i,
    input logic     [   RL_INDEX_W-1:0] walk_addr_i,
    input logic                         walk_read_i,
    input logic     [      LEVEL_W-1:0] item_level_i,
    input logic     [        PTR_W-1:0] item_read_ptr_i,
    input logic     [        PTR_W-1:0] item_write_ptr_i,
    input logic     [    ITEM_BITS-1:0] item_storage_i      [FIFO_DEPTH],
    input logic                         expand_i,
    input logic     [GRANT_COUNT_W-1:0] expand_left_i,
    input logic                         expand_read_i,
    input word_t                        expand_start_i,
    input onu_t                         expand_onu_i,
    input profile_t                     expand_profile_i,
    input logic     [      LEVEL_W-1:0] reserved_level_i,
    input logic     [        PTR_W-1:0] reserved_read_ptr_i,
    input logic     [        PTR_W-1:0] reserved_write_ptr_i,
    input logic     [   ENTRY_BITS-1:0] reserved_storage_i  [FIFO_DEPTH],
    input logic     [      LEVEL_W-1:0] dynamic_level_i,
    input logic     [        PTR_W-1:0] dynamic_read_ptr_i,
    input logic     [        PTR_W-1:0] dynamic_write_ptr_i,
    input logic     [   GRANT_BITS-1:0] dynamic_storage_i   [FIFO_DEPTH],
    input logic                         load_i,
    input logic                         take_dynamic_i,
    input logic                         last_sent_i
);

  `include "elw_formal.svh"

  // The merge holds at most one record in its output, a queue of reserved records and a queue of
  // list items, so these depths bound what the checker follows
  localparam int unsigned ITEMS = 2 * FIFO_DEPTH + 1;
  localparam int unsigned PIECES = FIFO_DEPTH + 1;
  localparam int unsigned DYNAMICS = FIFO_DEPTH + 1;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEMS + 1);
  localparam int unsigned PIECE_COUNT_W = $clog2(PIECES + 1);
  localparam int unsigned DYNAMIC_COUNT_W = $clog2(DYNAMICS + 1);

  typedef struct packed {
    map_entry_t record;
    logic appended;
    logic [GRANT_COUNT_W-1:0] count;
  } item_t;

  // Build the appended record that a sweep record makes at the given start
  /* verilator lint_off UNUSEDSIGNAL */
  // An appended record takes only the queue and words of its sweep record
  function automatic map_entry_t appended_record(sweep_grant_t piece, word_t start, onu_t onu,
                                                 profile_t profile);
    /* verilator lint_on UNUSEDSIGNAL */
    map_entry_t record;
    record = '0;
    record.grant.rec_type = MAP_GRANT;
    record.grant.queue = piece.queue;
    record.grant.onu = onu;
    record.grant.start_word = start;
    record.grant.length = piece.words;
    record.grant.profile = profile;
    return record;
  endfunction

  // Build in progress
  logic running_q;
  logic [RL_INDEX_W-1:0] count_q;
  logic dyn_done_q;
  logic read_back_q;
  logic sweep_back_q;
  logic [RL_INDEX_W-1:0] reads_q;

  // Records read and not yet sent, in stream order
  item_t items_q[ITEMS];
  logic [ITEM_COUNT_W-1:0] items_level_q;
  sweep_grant_t pieces_q[PIECES];
  logic [PIECE_COUNT_W-1:0] pieces_level_q;
  map_grant_t dynamics_q[DYNAMICS];
  logic [DYNAMIC_COUNT_W-1:0] dynamics_level_q;

  // Appended records still owed to the last item sent
  logic [GRANT_COUNT_W-1:0] chain_left_q;
  word_t chain_start_q;
  onu_t chain_onu_q;
  profile_t chain_profile_q;

  // Record sent from the cursor, a ghost of the merge's choice for the invariants
  logic out_dynamic_q;

  // Decode the beat and the stream it belongs to
  logic clear;
  logic record;
  logic closing;
  logic item_push;
  logic dynamic_push;
  map_entry_t dynamic_head;
  logic from_dynamic;
  logic from_chain;
  map_entry_t chain_record;
  logic kept;
  logic item_sent;
  logic piece_sent;
  logic dynamic_sent;
  logic drained;

  assign clear = start_i || abort_i;
  assign record = build_valid_o && build_ready_i && !build_last_o;
  assign closing = build_valid_o && build_ready_i && build_last_o;
  assign item_push = read_back_q && (rl_record_i.grant.rec_type == MAP_GRANT);
  assign dynamic_push = dyn_valid_i && dyn_ready_o && !clear;
  assign dynamic_head = '{placeholder: 1'b0, entry: '0, grant: dynamics_q[0]};
  assign from_dynamic = (dynamics_level_q != '0) && (build_o == dynamic_head);
  assign from_chain = !from_dynamic && (chain_left_q != '0);
  assign chain_record = appended_record(pieces_q[0], chain_start_q, chain_onu_q, chain_profile_q);
  assign kept = from_dynamic ||
      (from_chain ? ((pieces_level_q != '0) && (build_o == chain_record)) :
                    ((items_level_q != '0) && (build_o == items_q[0].record)));
  assign item_sent = record && kept && !from_dynamic && !from_chain;
  assign piece_sent = record && kept && from_chain;
  assign dynamic_sent = record && kept && from_dynamic;
  assign drained = (items_level_q == '0) && (pieces_level_q == '0) &&
      (dynamics_level_q == '0) && (chain_left_q == '0) && (reads_q == count_q) && !read_back_q;

  // Follow the build and the reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q <= '0;
      dyn_done_q <= 1'b0;
      read_back_q <= 1'b0;
      sweep_back_q <= 1'b0;
      reads_q <= '0;
    end else if (clear) begin
      running_q <= start_i;
      count_q <= item_count_i;
      dyn_done_q <= 1'b0;
      read_back_q <= 1'b0;
      sweep_back_q <= 1'b0;
      reads_q <= '0;
    end else begin
      read_back_q  <= rl_read_o;
      sweep_back_q <= sweep_read_o;
      if (read_back_q) reads_q <= reads_q + 1'b1;
      if (dyn_done_i) dyn_done_q <= 1'b1;
      if (closing) running_q <= 1'b0;
    end
  end

  // Queue the items, the sweep records and the cursor records as they come, and take each
  // record off its queue as it is sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_level_q <= '0;
      pieces_level_q <= '0;
      dynamics_level_q <= '0;
      chain_left_q <= '0;
      chain_start_q <= '0;
      chain_onu_q <= '0;
      chain_profile_q <= '0;
      out_dynamic_q <= 1'b0;
      for (int k = 0; k < ITEMS; k++) items_q[k] <= '0;
      for (int k = 0; k < PIECES; k++) pieces_q[k] <= '0;
      for (int k = 0; k < DYNAMICS; k++) dynamics_q[k] <= '0;
    end else if (clear) begin
      items_level_q <= '0;
      pieces_level_q <= '0;
      dynamics_level_q <= '0;
      chain_left_q <= '0;
      out_dynamic_q <= 1'b0;
    end else begin
      if (load_i) out_dynamic_q <= take_dynamic_i;

      // Send
      if (record && kept) begin
        if (from_dynamic) begin
          for (int k = 0; k + 1 < DYNAMICS; k++) dynamics_q[k] <= dynamics_q[k+1];
        end else if (from_chain) begin
          for (int k = 0; k + 1 < PIECES; k++) pieces_q[k] <= pieces_q[k+1];
          chain_left_q  <= chain_left_q - 1'b1;
          chain_start_q <= chain_start_q + pieces_q[0].words;
        end else begin
          for (int k = 0; k + 1 < ITEMS; k++) items_q[k] <= items_q[k+1];
          chain_left_q <= items_q[0].appended ? items_q[0].count : '0;
          chain_start_q <= build_o.grant.start_word + build_o.grant.length;
          chain_onu_q <= build_o.grant.onu;
          chain_profile_q <= build_o.grant.profile;
        end
      end

      // Queue after the send, so that a record sent in the cycle leaves room
      items_level_q <= items_level_q + ITEM_COUNT_W'(item_push) - ITEM_COUNT_W'(item_sent);
      pieces_level_q <= pieces_level_q + PIECE_COUNT_W'(sweep_back_q) - PIECE_COUNT_W'(piece_sent);
      dynamics_level_q <= dynamics_level_q + DYNAMIC_COUNT_W'(dynamic_push) -
          DYNAMIC_COUNT_W'(dynamic_sent);
      for (int k = 0; k < ITEMS; k++) begin
        if (item_push && (32'(items_level_q) - 32'(item_sent) == k)) begin
          items_q[k] <= '{record: rl_record_i, appended: rl_appended_i, count: rl_count_i};
        end
      end
      for (int k = 0; k < PIECES; k++) begin
        if (sweep_back_q && (32'(pieces_level_q) - 32'(piece_sent) == k)) begin
          pieces_q[k] <= sweep_rdata_i;
        end
      end
      for (int k = 0; k < DYNAMICS; k++) begin
        if (dynamic_push && (32'(dynamics_level_q) - 32'(dynamic_sent) == k)) begin
          dynamics_q[k] <= dyn_i;
        end
      end
    end
  end

  // Compare a record with the next record of the other stream. A reserved record goes first on
  // a tie.
  logic  reserved_next;
  word_t reserved_start;
  logic  ordered;
  logic  out_ordered;

  assign reserved_next = (chain_left_q != '0) || (items_level_q != '0);
  assign reserved_start = (chain_left_q != '0) ? chain_start_q : items_q[0].record.grant.start_word;

  // Tell whether a record from the given stream starts before the head of the other one
  function automatic logic starts_first(logic dynamic, word_t start);
    return dynamic ? !(reserved_next && (start >= reserved_start)) :
        !((dynamics_level_q != '0) && (start > dynamics_q[0].start_word));
  endfunction

  assign ordered = starts_first(from_dynamic, build_o.grant.start_word);
  assign out_ordered = starts_first(out_dynamic_q, build_o.grant.start_word);

  // Each record sent is the next one of its stream, unchanged, and starts no later than the
  // next record of the other stream. Reserved records keep the order of the list with each
  // item's appended records after it, and cursor records keep theirs.
  `ELW_PROPERTY_NOW(merge_records_kept, clk_i, rst_ni, !(record && !kept))
  `ELW_PROPERTY_NOW(merge_records_ordered, clk_i, rst_ni, !(record && !ordered))
  `ELW_PROPERTY_NOW(merge_streams_drained, clk_i, rst_ni, !(closing && !drained))

  // Reserve and cursor rules: a list item that is a record carries the fixed, fronthaul or
  // ranging flag and a cursor record none of them, no cursor record comes once the cursor is
  // done, and the item count holds through the build
  logic item_marked;
  logic dynamic_plain;
  logic done_held;
  logic count_held;

  assign item_marked = !item_push || rl_record_i.grant.flags.fixed ||
      rl_record_i.grant.flags.fronthaul || rl_record_i.grant.flags.ranging;
  assign dynamic_plain = !dyn_valid_i || !(dyn_i.flags.fixed || dyn_i.flags.fronthaul ||
                                           dyn_i.flags.ranging);
  assign done_held = clear || !((dyn_done_q && !dyn_done_i) || (dyn_done_i && dyn_valid_i));
  assign count_held = clear || !running_q || (item_count_i == count_q);

  `ELW_RULE_NOW(list_records_marked, clk_i, rst_ni, item_marked)
  `ELW_RULE_NOW(cursor_records_plain, clk_i, rst_ni, dynamic_plain)
  `ELW_RULE_NOW(cursor_done_held, clk_i, rst_ni, done_held)
  `ELW_RULE_NOW(list_count_held, clk_i, rst_ni, count_held)

  // Invariants on the merge state. The item layout copies the merge's own item_t.
  logic queues_kept;

  // Queue levels and pointers, and the marks of the queued items and cursor records
  logic marks_kept;

  always_comb begin
    marks_kept = 1'b1;
    for (int i = 0; i < ITEMS; i++) begin
      if ((i < 32'(items_level_q)) && !(items_q[i].record.grant.flags.fixed ||
                                        items_q[i].record.grant.flags.fronthaul ||
                                        items_q[i].record.grant.flags.ranging)) begin
        marks_kept = 1'b0;
      end
    end
    for (int d = 0; d < DYNAMICS; d++) begin
      if ((d < 32'(dynamics_level_q)) && (dynamics_q[d].flags.fixed ||
                                          dynamics_q[d].flags.fronthaul ||
                                          dynamics_q[d].flags.ranging)) begin
        marks_kept = 1'b0;
      end
    end
  end

  assign queues_kept = marks_kept && (32'(item_level_i) <= FIFO_DEPTH) &&
      (32'(reserved_level_i) <= FIFO_DEPTH) && (32'(dynamic_level_i) <= FIFO_DEPTH) &&
      (item_write_ptr_i == PTR_W'(32'(item_read_ptr_i) + 32'(item_level_i))) &&
      (reserved_write_ptr_i == PTR_W'(32'(reserved_read_ptr_i) + 32'(reserved_level_i))) &&
      (dynamic_write_ptr_i == PTR_W'(32'(dynamic_read_ptr_i) + 32'(dynamic_level_i))) &&
      (32'(item_level_i) + 32'(walk_read_i) <= FIFO_DEPTH) &&
      (32'(reserved_level_i) + 32'(expand_read_i) <= FIFO_DEPTH) &&
      (32'(items_level_q) <= ITEMS) && (32'(pieces_level_q) <= PIECES) &&
      (32'(dynamics_level_q) <= DYNAMICS);

  // Match the cursor records held in the output and the dynamic queue
  logic out_record;
  logic out_dynamic;
  logic dynamic_kept;
  logic [PTR_W-1:0] dynamic_slot;

  assign out_record  = build_valid_o && !build_last_o;
  assign out_dynamic = out_record && out_dynamic_q;

  always_comb begin
    dynamic_kept = (32'(dynamics_level_q) == 32'(dynamic_level_i) + 32'(out_dynamic)) &&
        (!out_dynamic || (build_o == dynamic_head));
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      dynamic_slot = PTR_W'(32'(dynamic_read_ptr_i) + k);
      for (int d = 0; d < DYNAMICS; d++) begin
        if ((k < 32'(dynamic_level_i)) && (d == k + 32'(out_dynamic)) &&
            (map_grant_t'(dynamic_storage_i[dynamic_slot]) != dynamics_q[d])) begin
          dynamic_kept = 1'b0;
        end
      end
    end
  end

  // Walk the reserved records held in the output and the reserved queue in stream order, then
  // the expansion and the item queue, against the checker's queues
  logic reserved_kept;
  logic held_valid;
  map_entry_t held;
  int unsigned matched_items;
  int unsigned matched_pieces;
  logic [GRANT_COUNT_W-1:0] left;
  word_t next_start;
  onu_t next_onu;
  profile_t next_profile;
  map_entry_t expected;
  item_t queued_item;
  item_t stored_item;
  logic [PTR_W-1:0] reserved_slot;
  logic [PTR_W-1:0] item_slot;

  always_comb begin
    reserved_kept = 1'b1;
    expected = '0;
    queued_item = '0;
    stored_item = '0;
    reserved_slot = '0;
    item_slot = '0;
    matched_items = 0;
    matched_pieces = 0;
    left = chain_left_q;
    next_start = chain_start_q;
    next_onu = chain_onu_q;
    next_profile = chain_profile_q;
    for (int k = 0; k <= FIFO_DEPTH; k++) begin
      reserved_slot = PTR_W'(32'(reserved_read_ptr_i) + k - 1);
      held_valid = (k == 0) ? (out_record && !out_dynamic_q) : (k - 1 < 32'(reserved_level_i));
      held = (k == 0) ? build_o : map_entry_t'(reserved_storage_i[reserved_slot]);
      if (held_valid) begin
        if (left != '0) begin
          expected = '0;
          for (int p = 0; p < PIECES; p++) begin
            if (p == matched_pieces) begin
              expected   = appended_record(pieces_q[p], next_start, next_onu, next_profile);
              next_start = next_start + pieces_q[p].words;
            end
          end
          if ((matched_pieces >= 32'(pieces_level_q)) || (held != expected)) reserved_kept = 1'b0;
          matched_pieces = matched_pieces + 1;
          left = left - 1'b1;
        end else begin
          queued_item = '0;
          for (int i = 0; i < ITEMS; i++) begin
            if (i == matched_items) queued_item = items_q[i];
          end
          if ((matched_items >= 32'(items_level_q)) || (held != queued_item.record)) begin
            reserved_kept = 1'b0;
          end
          matched_items = matched_items + 1;
          left = queued_item.appended ? queued_item.count : '0;
          next_start = held.grant.start_word + held.grant.length;
          next_onu = held.grant.onu;
          next_profile = held.grant.profile;
        end
      end
    end

    // Every sweep record read belongs to a held record, and the expansion owes the rest
    if (matched_pieces != 32'(pieces_level_q)) reserved_kept = 1'b0;
    if (expand_i != (expand_left_i != '0)) reserved_kept = 1'b0;
    if (left != '0) begin
      if ((32'(expand_left_i) + 32'(expand_read_i) != 32'(left)) ||
          (expand_start_i != next_start) || (expand_onu_i != next_onu) ||
          (expand_profile_i != next_profile)) begin
        reserved_kept = 1'b0;
      end
    end else if (expand_i || expand_read_i) begin
      reserved_kept = 1'b0;
    end

    // The item queue holds the rest of the items read
    if (32'(items_level_q) != matched_items + 32'(item_level_i)) reserved_kept = 1'b0;
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      item_slot = PTR_W'(32'(item_read_ptr_i) + k);
      stored_item = '{
          record: item_storage_i[item_slot][ITEM_BITS-1-:ENTRY_BITS],
          appended: item_storage_i[item_slot][SWEEP_INDEX_W+GRANT_COUNT_W],
          count: item_storage_i[item_slot][GRANT_COUNT_W-1:0]
      };
      for (int i = 0; i < ITEMS; i++) begin
        if ((k < 32'(item_level_i)) && (i == matched_items + k) &&
            (stored_item != items_q[i])) begin
          reserved_kept = 1'b0;
        end
      end
    end
  end

  // Relate the walk, the build and the closing beat to the checker
  logic walk_kept;
  logic build_kept;

  assign walk_kept = (read_back_q == walk_read_i) &&
      (32'(walk_addr_i) == 32'(reads_q) + 32'(walk_read_i)) &&
      (!running_q || (walk_addr_i <= count_q));
  assign build_kept = (running_q == running_i) && (!build_valid_o || running_i) &&
      (!(build_valid_o && !build_last_o) || out_ordered) &&
      (!(out_record && !out_dynamic_q && (dynamics_level_q == '0)) || dyn_done_q) &&
      (!out_dynamic || reserved_next ||
       ((walk_addr_i == count_q) && !walk_read_i && (item_level_i == '0) && !expand_i &&
        !expand_read_i)) &&
      (!build_last_o || build_valid_o) &&
      (!(running_i && last_sent_i) || (build_valid_o && build_last_o && dyn_done_q)) &&
      (!(build_valid_o && build_last_o) ||
       (drained && (item_level_i == '0) && (reserved_level_i == '0) && (dynamic_level_i == '0) &&
        !expand_i && !expand_read_i && last_sent_i));

  `ELW_INVARIANT(state_merge_queues, clk_i, rst_ni, queues_kept)
  `ELW_INVARIANT(state_merge_dynamic, clk_i, rst_ni, dynamic_kept)
  `ELW_INVARIANT(state_merge_reserved, clk_i, rst_ni, reserved_kept)
  `ELW_INVARIANT(state_merge_walk, clk_i, rst_ni, walk_kept)
  `ELW_INVARIANT(state_merge_build, clk_i, rst_ni, build_kept)

endmodule

`ifndef ELW_FORMAL
bind elw_plc_merge elw_plc_merge_props u_merge_props (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .start_i             (start_i),
    .abort_i             (abort_i),
    .item_count_i        (item_count_i),
    .rl_read_o           (rl_read_o),
    .rl_record_i         (rl_record_i),
    .rl_appended_i       (rl_appended_i),
    .rl_count_i          (rl_count_i),
    .sweep_read_o        (sweep_read_o),
    .sweep_rdata_i       (sweep_rdata_i),
    .dyn_valid_i         (dyn_valid_i),
    .dyn_ready_o         (dyn_ready_o),
    .dyn_i               (dyn_i),
    .dyn_done_i          (dyn_done_i),
    .build_valid_o       (build_valid_o),
    .build_ready_i       (build_ready_i),
    .build_o             (build_o),
    .build_last_o        (build_last_o),
    .running_i           (running_q),
    .walk_addr_i         (walk_addr_q),
    .walk_read_i         (walk_read_q),
    .item_level_i        (item_level),
    .item_read_ptr_i     (u_item_fifo.read_ptr_q),
    .item_write_ptr_i    (u_item_fifo.write_ptr_q),
    .item_storage_i      (u_item_fifo.storage_q),
    .expand_i            (expand_q),
    .expand_left_i       (expand_left_q),
    .expand_read_i       (expand_read_q),
    .expand_start_i      (expand_start_q),
    .expand_onu_i        (expand_onu_q),
    .expand_profile_i    (expand_profile_q),
    .reserved_level_i    (reserved_level),
    .reserved_read_ptr_i (u_reserved_fifo.read_ptr_q),
    .reserved_write_ptr_i(u_reserved_fifo.write_ptr_q),
    .reserved_storage_i  (u_reserved_fifo.storage_q),
    .dynamic_level_i     (dynamic_level),
    .dynamic_read_ptr_i  (u_dynamic_fifo.read_ptr_q),
    .dynamic_write_ptr_i (u_dynamic_fifo.write_ptr_q),
    .dynamic_storage_i   (u_dynamic_fifo.storage_q),
    .load_i              (load),
    .take_dynamic_i      (take_dynamic),
    .last_sent_i         (last_sent_q)
);
`endif
