// Appends pass properties

module elw_plc_appends_props
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                  start_i,
    input logic                  abort_i,
    input logic [RL_INDEX_W-1:0] item_count_i,
    input logic [     POS_W-1:0] limit_i,

    // Reserved list reads
    input logic                        rl_read_o,
    input logic       [RL_INDEX_W-1:0] rl_read_addr_o,
    input map_entry_t                  rl_record_i,
    input logic       [     POS_W-1:0] rl_start_i,
    input logic       [     POS_W-1:0] rl_end_i,

    // Reserved list write-back
    input logic                        rl_write_o,
    input logic       [RL_INDEX_W-1:0] rl_write_addr_o,
    input map_entry_t                  rl_record_o,
    input logic       [     POS_W-1:0] rl_start_o,
    input logic       [     POS_W-1:0] rl_end_o,

    // Appends state, read only by the invariants
    input logic                        passing_i,
    input logic                        reading_i,
    input logic                        finish_i,
    input logic                        done_last_i,
    input logic                        read_valid_i,
    input logic       [RL_INDEX_W-1:0] read_addr_i,
    input logic                        item_valid_i,
    input logic       [RL_INDEX_W-1:0] item_index_i,
    input map_entry_t                  item_record_i,
    input logic       [     POS_W-1:0] item_start_i,
    input logic       [     POS_W-1:0] item_end_i,
    input logic                        cand_valid_i,
    input logic                        cand_last_i,
    input logic       [RL_INDEX_W-1:0] cand_index_i,
    input map_entry_t                  cand_record_i,
    input logic       [     POS_W-1:0] cand_start_i,
    input logic       [     POS_W-1:0] cand_end_i,
    input logic       [     POS_W-1:0] cand_sum_i,
    input logic       [     POS_W-1:0] cand_next_i
);

  `include "elw_formal.svh"

  localparam int unsigned COUNT_W = RL_INDEX_W + 1;
  localparam logic [POS_W-1:0] LIMIT = POS_W'(WORDS_PER_FRAME + MAX_SPAN);

  // Pass in progress and its list as read
  logic passing_q;
  logic [RL_INDEX_W-1:0] count_q;
  logic [POS_W-1:0] limit_q;
  logic read_back_q;
  logic [RL_INDEX_W-1:0] read_index_q;
  logic [COUNT_W-1:0] reads_q;
  logic [COUNT_W-1:0] writes_q;
  map_entry_t read_record_q[RL_DEPTH];
  logic [POS_W-1:0] read_start_q[RL_DEPTH];
  logic [POS_W-1:0] read_end_q[RL_DEPTH];

  // Order of the list as read. A list out of start order, or with an item that starts inside the
  // footprint of one before it, is exempt here, as a list that overlaps itself is in the merge.
  logic have_read_q;
  logic [POS_W-1:0] last_start_q;
  logic [POS_W-1:0] reach_q;
  logic disorder_q;

  // Last item written back with a footprint
  logic have_prev_q;
  logic [RL_INDEX_W-1:0] prev_index_q;
  logic [POS_W-1:0] prev_end_q;

  // Decode the read and the write
  logic clear;
  logic read_used;
  logic write;
  logic write_used;

  assign clear = start_i || abort_i;
  assign read_used = rl_end_i > rl_start_i;
  assign write = rl_write_o && !clear;
  assign write_used = rl_end_o > rl_start_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passing_q <= 1'b0;
      count_q <= '0;
      limit_q <= '0;
      read_back_q <= 1'b0;
      read_index_q <= '0;
      reads_q <= '0;
      writes_q <= '0;
      have_read_q <= 1'b0;
      last_start_q <= '0;
      reach_q <= '0;
      disorder_q <= 1'b0;
      have_prev_q <= 1'b0;
      prev_index_q <= '0;
      prev_end_q <= '0;
    end else if (clear) begin
      passing_q <= start_i;
      count_q <= item_count_i;
      limit_q <= limit_i;
      read_back_q <= 1'b0;
      reads_q <= '0;
      writes_q <= '0;
      have_read_q <= 1'b0;
      reach_q <= '0;
      disorder_q <= 1'b0;
      have_prev_q <= 1'b0;
    end else begin
      read_back_q  <= rl_read_o;
      read_index_q <= rl_read_addr_o;

      // Note each item read and whether it keeps the start order and clears the items before it
      if (read_back_q) begin
        reads_q <= reads_q + 1'b1;
        have_read_q <= 1'b1;
        last_start_q <= rl_start_i;
        if (read_used && (rl_end_i > reach_q)) reach_q <= rl_end_i;
        if ((have_read_q && (rl_start_i < last_start_q)) || (rl_start_i < reach_q)) begin
          disorder_q <= 1'b1;
        end
      end

      // Note each item written back
      if (write) begin
        writes_q <= writes_q + 1'b1;
        if (write_used) begin
          have_prev_q  <= 1'b1;
          prev_index_q <= rl_write_addr_o;
          prev_end_q   <= rl_end_o;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_back_q && !clear) begin
      read_record_q[read_index_q] <= rl_record_i;
      read_start_q[read_index_q]  <= rl_start_i;
      read_end_q[read_index_q]    <= rl_end_i;
    end
  end

  // Each item is written back once and in list order with the record and start it was read with
  // and an end no lower, so it still holds its record's footprint. An item with a footprint
  // starts at or after the end of the item with a footprint written before it.
  logic kept;
  logic apart;

  assign kept = !write || ((32'(rl_write_addr_o) == 32'(writes_q)) && (writes_q < reads_q) &&
                           (rl_record_o == read_record_q[rl_write_addr_o]) &&
                           (rl_start_o == read_start_q[rl_write_addr_o]) &&
                           (rl_end_o >= read_end_q[rl_write_addr_o]));
  assign apart = !(write && write_used && have_prev_q && !disorder_q && (rl_start_o < prev_end_q));

  `ELW_PROPERTY_NOW(appends_items_kept, clk_i, rst_ni, kept)
  `ELW_PROPERTY_NOW(appends_items_apart, clk_i, rst_ni, apart)

  // Reserve rules: the item count and the limit hold through the pass, and items and the limit
  // end within the span
  logic list_held;
  logic list_in_span;

  assign list_held = clear || !passing_q || ((item_count_i == count_q) && (limit_i == limit_q));
  assign list_in_span = (limit_i <= LIMIT) && (!read_back_q || (rl_end_i <= LIMIT));

  `ELW_RULE_NOW(list_held_in_pass, clk_i, rst_ni, list_held)
  `ELW_RULE_NOW(list_items_in_span, clk_i, rst_ni, list_in_span)

  // Invariants on the pipeline of the pass: each stage holds the item read at its place, the
  // stages follow the reads with no hole, and while the list keeps its order every end held or
  // written lies before the start of every item after it
  logic [COUNT_W-1:0] item_place;
  logic [COUNT_W-1:0] cand_place;
  logic [COUNT_W-1:0] done_place;
  logic [POS_W-1:0] cand_bound;
  logic [POS_W-1:0] done_bound;
  logic [POS_W-1:0] horizon;
  logic [RL_INDEX_W-1:0] item_next;
  logic cand_has_next;
  logic prev_last;
  logic stages_busy;
  logic [RL_INDEX_W-1:0] done_next;
  logic done_used;
  logic cand_used;
  logic item_used;
  logic stages_kept;
  logic order_kept;

  assign done_place = writes_q;
  assign cand_place = writes_q + COUNT_W'(rl_write_o);
  assign item_place = cand_place + COUNT_W'(cand_valid_i);
  assign item_next = cand_index_i + 1'b1;
  assign cand_has_next = 32'(cand_index_i) + 1 < 32'(count_q);
  assign prev_last = 32'(prev_index_q) + 1 >= 32'(count_q);
  assign stages_busy = read_valid_i || item_valid_i || cand_valid_i || rl_write_o;
  assign done_next = rl_write_addr_o + 1'b1;
  assign cand_bound = (cand_has_next && (read_start_q[item_next] < limit_q)) ?
      read_start_q[item_next] : limit_q;
  assign done_bound = ((32'(rl_write_addr_o) + 1 < 32'(count_q)) &&
                       (read_start_q[done_next] < limit_q)) ? read_start_q[done_next] : limit_q;
  assign horizon = (reach_q > last_start_q) ? reach_q : last_start_q;
  assign done_used = rl_write_o && (rl_end_o > rl_start_o);
  assign cand_used = cand_valid_i && (cand_end_i > cand_start_i);
  assign item_used = item_valid_i && (item_end_i > item_start_i);

  always_comb begin
    stages_kept = (passing_q == passing_i) && (read_back_q == read_valid_i) &&
        (reads_q == writes_q + COUNT_W'(rl_write_o) + COUNT_W'(cand_valid_i) +
         COUNT_W'(item_valid_i)) && (reads_q <= COUNT_W'(count_q));
    if (passing_q && ((32'(read_addr_i) != 32'(reads_q) + 32'(read_valid_i)) ||
                      (read_addr_i > count_q))) begin
      stages_kept = 1'b0;
    end
    if (read_valid_i && (32'(read_index_q) + 1 != 32'(read_addr_i))) stages_kept = 1'b0;
    if (!passing_q && stages_busy) stages_kept = 1'b0;
    if (passing_q && !reading_i && (stages_busy || (reads_q != COUNT_W'(count_q)))) begin
      stages_kept = 1'b0;
    end
    if (finish_i && !(reading_i && !stages_busy && (reads_q == COUNT_W'(count_q)))) begin
      stages_kept = 1'b0;
    end
    if (rl_write_o && (done_last_i != !(32'(rl_write_addr_o) + 1 < 32'(count_q)))) begin
      stages_kept = 1'b0;
    end

    // Reads go out in consecutive cycles, so each stage is followed by the next item
    if ((item_valid_i && (32'(item_index_i) + 1 < 32'(count_q)) && !read_valid_i) ||
        (cand_valid_i && (32'(cand_index_i) + 1 < 32'(count_q)) && !item_valid_i) ||
        (rl_write_o && (32'(rl_write_addr_o) + 1 < 32'(count_q)) && !cand_valid_i)) begin
      stages_kept = 1'b0;
    end
    if (item_valid_i && ((32'(item_index_i) != 32'(item_place)) ||
                         (item_record_i != read_record_q[item_index_i]) ||
                         (item_start_i != read_start_q[item_index_i]) ||
                         (item_end_i != read_end_q[item_index_i]) || (item_end_i > LIMIT))) begin
      stages_kept = 1'b0;
    end
    if (cand_valid_i && ((32'(cand_index_i) != 32'(cand_place)) ||
                         (cand_record_i != read_record_q[cand_index_i]) ||
                         (cand_start_i != read_start_q[cand_index_i]) ||
                         (cand_end_i != read_end_q[cand_index_i]) || (cand_end_i > LIMIT) ||
                         (cand_sum_i < cand_end_i) || (cand_next_i != cand_bound) ||
                         (cand_last_i != !(32'(cand_index_i) + 1 < 32'(count_q))) ||
                         ((32'(cand_index_i) + 1 < 32'(count_q)) &&
                          (32'(reads_q) < 32'(cand_index_i) + 2)))) begin
      stages_kept = 1'b0;
    end
    if (rl_write_o && ((32'(rl_write_addr_o) != 32'(done_place)) ||
                       (rl_record_o != read_record_q[rl_write_addr_o]) ||
                       (rl_start_o != read_start_q[rl_write_addr_o]) ||
                       !((rl_end_o == read_end_q[rl_write_addr_o]) ||
                         ((rl_end_o >= read_end_q[rl_write_addr_o]) && (rl_end_o <= done_bound))) ||
                       ((32'(rl_write_addr_o) + 1 < 32'(count_q)) &&
                        (32'(reads_q) < 32'(rl_write_addr_o) + 2)))) begin
      stages_kept = 1'b0;
    end
  end

  always_comb begin
    order_kept = 1'b1;
    if (!disorder_q) begin
      if (have_prev_q && !((prev_end_q <= horizon) || prev_last)) begin
        order_kept = 1'b0;
      end
      if (done_used && !((rl_end_o <= horizon) || (32'(rl_write_addr_o) + 1 >= 32'(count_q)))) begin
        order_kept = 1'b0;
      end
      if (have_prev_q && ((rl_write_o && (rl_start_o < prev_end_q)) ||
                          (cand_valid_i && (cand_start_i < prev_end_q)) ||
                          (item_valid_i && (item_start_i < prev_end_q)))) begin
        order_kept = 1'b0;
      end
      if (done_used && ((cand_valid_i && (cand_start_i < rl_end_o)) ||
                        (item_valid_i && (item_start_i < rl_end_o)))) begin
        order_kept = 1'b0;
      end
      if ((cand_used && (cand_end_i > reach_q)) || (item_used && (item_end_i > reach_q)) ||
          (cand_used && item_valid_i && (item_start_i < cand_end_i))) begin
        order_kept = 1'b0;
      end
      if (have_prev_q && (32'(prev_index_q) >= 32'(writes_q))) order_kept = 1'b0;

      // Keep the starts held in the stages in list order, up to the last start read
      if ((rl_write_o && (rl_start_o > last_start_q)) ||
          (cand_valid_i && (cand_start_i > last_start_q)) ||
          (item_valid_i && (item_start_i > last_start_q)) ||
          (rl_write_o && cand_valid_i && (rl_start_o > cand_start_i)) ||
          (cand_valid_i && item_valid_i && (cand_start_i > item_start_i)) ||
          (rl_write_o && item_valid_i && (rl_start_o > item_start_i))) begin
        order_kept = 1'b0;
      end
      if (rl_write_o && (read_end_q[rl_write_addr_o] > rl_start_o) &&
          (read_end_q[rl_write_addr_o] > reach_q)) begin
        order_kept = 1'b0;
      end
    end

    // Follow the reads in the order registers
    if ((have_read_q != (reads_q != '0)) || (reach_q > LIMIT) || (limit_q > LIMIT) ||
        (!have_read_q && (reach_q != '0)) ||
        (have_read_q && (last_start_q != read_start_q[RL_INDEX_W'(reads_q - 1'b1)]))) begin
      order_kept = 1'b0;
    end
    if (rl_write_o && (read_end_q[rl_write_addr_o] > LIMIT)) order_kept = 1'b0;
  end

  `ELW_INVARIANT(state_appends_stages, clk_i, rst_ni, stages_kept)
  `ELW_INVARIANT(state_appends_order, clk_i, rst_ni, order_kept)

endmodule

`ifndef ELW_FORMAL
bind elw_plc_appends elw_plc_appends_props u_appends_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .abort_i        (abort_i),
    .item_count_i   (item_count_i),
    .limit_i        (limit_i),
    .rl_read_o      (rl_read_o),
    .rl_read_addr_o (rl_read_addr_o),
    .rl_record_i    (rl_record_i),
    .rl_start_i     (rl_start_i),
    .rl_end_i       (rl_end_i),
    .rl_write_o     (rl_write_o),
    .rl_write_addr_o(rl_write_addr_o),
    .rl_record_o    (rl_record_o),
    .rl_start_o     (rl_start_o),
    .rl_end_o       (rl_end_o),
    .passing_i      (state_q != APPEND_IDLE),
    .reading_i      (state_q == APPEND_RUN),
    .finish_i       (finish_q),
    .done_last_i    (done_last_q),
    .read_valid_i   (read_valid_q),
    .read_addr_i    (read_addr_q),
    .item_valid_i   (item_valid_q),
    .item_index_i   (item_index_q),
    .item_record_i  (item_record_q),
    .item_start_i   (item_start_q),
    .item_end_i     (item_end_q),
    .cand_valid_i   (cand_valid_q),
    .cand_last_i    (cand_last_q),
    .cand_index_i   (cand_index_q),
    .cand_record_i  (cand_record_q),
    .cand_start_i   (cand_start_q),
    .cand_end_i     (cand_end_q),
    .cand_sum_i     (cand_sum_q),
    .cand_next_i    (cand_next_q)
);
`endif
