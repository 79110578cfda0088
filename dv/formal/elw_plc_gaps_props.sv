// Free-gap list properties

module elw_plc_gaps_props
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned ITEMS = PERIODIC_ENTRIES + 2,
    localparam int unsigned GAP_DEPTH = PERIODIC_ENTRIES + 3,
    localparam int unsigned GAP_INDEX_W = $clog2(GAP_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // List control
    input logic             clear_i,
    input logic [POS_W-1:0] limit_i,

    // Reserved items in start order
    input logic             item_valid_i,
    input logic [POS_W-1:0] item_start_i,
    input logic [POS_W-1:0] item_end_i,
    input logic             finish_i,

    // Gaps
    input logic                   gap_valid_o,
    input logic [GAP_INDEX_W-1:0] gap_index_o,
    input logic [      POS_W-1:0] gap_start_o,
    input logic [      POS_W-1:0] gap_length_o,

    // Builder state, read only by the invariants
    input logic [      POS_W-1:0] cover_i,
    input logic [GAP_INDEX_W-1:0] count_i,
    input logic                   stage_valid_i,
    input logic [      POS_W-1:0] stage_start_i,
    input logic [      POS_W-1:0] stage_end_i
);

  `include "elw_formal.svh"

  localparam int unsigned SUM_W = POS_W + 1;
  localparam logic [SUM_W-1:0] LIMIT = SUM_W'(WORDS_PER_FRAME + MAX_SPAN);

  // List in progress
  logic limit_set_q;
  logic [POS_W-1:0] limit_q;
  logic finished_q;
  logic [$clog2(ITEMS+1)-1:0] items_q;
  logic [ITEMS-1:0] item_kept_q;
  logic [POS_W-1:0] item_first_q[ITEMS];
  logic [POS_W-1:0] item_last_q[ITEMS];
  logic have_start_q;
  logic [POS_W-1:0] last_start_q;
  logic [POS_W-1:0] reach_q;
  logic [$clog2(GAP_DEPTH+1)-1:0] gaps_q;
  logic [SUM_W-1:0] gap_first_q[GAP_DEPTH];
  logic [SUM_W-1:0] gap_last_q[GAP_DEPTH];

  // Decode the new item and gap
  logic item_used;
  logic [SUM_W-1:0] gap_end;
  logic [SUM_W-1:0] prev_end;
  logic gap_hits_item;
  logic item_hits_gap;

  assign item_used = item_valid_i && (item_end_i > item_start_i);
  assign gap_end   = SUM_W'(gap_start_o) + SUM_W'(gap_length_o);

  // Compare the new gap with the items and the new item with the gaps of the list
  always_comb begin
    prev_end = '0;
    gap_hits_item = item_used && (gap_end > SUM_W'(item_start_i)) &&
        (SUM_W'(gap_start_o) < SUM_W'(item_end_i));
    item_hits_gap = 1'b0;
    for (int i = 0; i < ITEMS; i++) begin
      if (item_kept_q[i] && (gap_end > SUM_W'(item_first_q[i])) &&
          (SUM_W'(gap_start_o) < SUM_W'(item_last_q[i]))) begin
        gap_hits_item = 1'b1;
      end
    end
    for (int g = 0; g < GAP_DEPTH; g++) begin
      if (g + 1 == 32'(gaps_q)) prev_end = gap_last_q[g];
      if ((g < 32'(gaps_q)) && (gap_last_q[g] > SUM_W'(item_start_i)) &&
          (gap_first_q[g] < SUM_W'(item_end_i))) begin
        item_hits_gap = 1'b1;
      end
    end
  end

  // Follow the items and gaps of the list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_set_q <= 1'b0;
      limit_q <= '0;
      finished_q <= 1'b0;
      items_q <= '0;
      item_kept_q <= '0;
      have_start_q <= 1'b0;
      last_start_q <= '0;
      reach_q <= '0;
      gaps_q <= '0;
      for (int i = 0; i < ITEMS; i++) begin
        item_first_q[i] <= '0;
        item_last_q[i]  <= '0;
      end
      for (int g = 0; g < GAP_DEPTH; g++) begin
        gap_first_q[g] <= '0;
        gap_last_q[g]  <= '0;
      end
    end else if (clear_i) begin
      limit_set_q <= 1'b0;
      finished_q <= 1'b0;
      items_q <= '0;
      item_kept_q <= '0;
      have_start_q <= 1'b0;
      reach_q <= '0;
      gaps_q <= '0;
    end else begin
      if ((item_valid_i || finish_i) && !limit_set_q) begin
        limit_set_q <= 1'b1;
        limit_q <= limit_i;
      end
      if (finish_i) finished_q <= 1'b1;
      if (item_valid_i) items_q <= items_q + 1'b1;
      if (item_used) begin
        have_start_q <= 1'b1;
        last_start_q <= item_start_i;
        if (item_end_i > reach_q) reach_q <= item_end_i;
        for (int i = 0; i < ITEMS; i++) begin
          if (32'(items_q) == i) begin
            item_kept_q[i]  <= 1'b1;
            item_first_q[i] <= item_start_i;
            item_last_q[i]  <= item_end_i;
          end
        end
      end
      if (gap_valid_o) begin
        gaps_q <= gaps_q + 1'b1;
        for (int g = 0; g < GAP_DEPTH; g++) begin
          if (32'(gaps_q) == g) begin
            gap_first_q[g] <= SUM_W'(gap_start_o);
            gap_last_q[g]  <= gap_end;
          end
        end
      end
    end
  end

  // Gaps in ascending order at their list places, not empty, inside the limit, and clear of every
  // reserved footprint of the build. A clear drops the gap and the item of its cycle.
  logic gap_in_order;
  logic gap_clear;

  assign gap_in_order = clear_i || !gap_valid_o ||
      ((gap_length_o != '0) && (gap_end <= SUM_W'(limit_q)) && (gap_start_o >= prev_end) &&
       (32'(gap_index_o) == 32'(gaps_q)));
  assign gap_clear = clear_i || !((gap_valid_o && gap_hits_item) || (item_used && item_hits_gap));

  `ELW_PROPERTY_NOW(gaps_in_order, clk_i, rst_ni, gap_in_order)
  `ELW_PROPERTY_NOW(gaps_clear_of_items, clk_i, rst_ni, gap_clear)

  // Appends rules: items by start and at most one per list entry, the finish once after the last
  // item, the limit inside the span and held from the first item or finish to the last
  logic item_in_order;
  logic item_in_list;
  logic limit_kept;

  assign item_in_order = clear_i || !item_used || !have_start_q || (item_start_i >= last_start_q);
  assign item_in_list = clear_i ||
      !((item_valid_i && ((32'(items_q) >= ITEMS) || finished_q || finish_i)) ||
        (finish_i && finished_q));
  assign limit_kept = (SUM_W'(limit_i) <= LIMIT) &&
      (clear_i || !(item_valid_i || finish_i) || !limit_set_q || (limit_i == limit_q));

  `ELW_RULE_NOW(items_ascending, clk_i, rst_ni, item_in_order)
  `ELW_RULE_NOW(items_bound, clk_i, rst_ni, item_in_list)
  `ELW_RULE_NOW(limit_held, clk_i, rst_ni, limit_kept)

  // Invariants on the builder state
  logic stored_kept;
  logic pending_kept;

  // Tell whether a gap is clear of the items and ends before the next one
  function automatic logic gap_kept(logic [SUM_W-1:0] first, logic [SUM_W-1:0] last);
    logic kept;
    kept = (first < last) && (last <= SUM_W'(limit_q)) &&
        (finished_q || (have_start_q && (last <= SUM_W'(last_start_q))));
    for (int i = 0; i < ITEMS; i++) begin
      if (item_kept_q[i] && (last > SUM_W'(item_first_q[i])) &&
          (first < SUM_W'(item_last_q[i]))) begin
        kept = 1'b0;
      end
    end
    return kept;
  endfunction

  always_comb begin
    stored_kept = (32'(items_q) <= ITEMS) && (32'(gaps_q) <= GAP_DEPTH) &&
        (SUM_W'(limit_q) <= LIMIT) &&
        (limit_set_q || ((items_q == '0) && !finished_q && (gaps_q == '0) && !gap_valid_o &&
                         !stage_valid_i));
    for (int g = 0; g < GAP_DEPTH; g++) begin
      if ((g < 32'(gaps_q)) && !gap_kept(gap_first_q[g], gap_last_q[g])) stored_kept = 1'b0;
      if ((g > 0) && (g < 32'(gaps_q)) && (gap_first_q[g] < gap_last_q[g-1])) stored_kept = 1'b0;
    end
    if ((have_start_q != (item_kept_q != '0)) || (!have_start_q && (reach_q != '0)) ||
        (have_start_q && (last_start_q >= reach_q))) begin
      stored_kept = 1'b0;
    end
    for (int i = 0; i < ITEMS; i++) begin
      if (item_kept_q[i] && ((i >= 32'(items_q)) || (item_last_q[i] > reach_q) ||
                             (item_first_q[i] > last_start_q))) begin
        stored_kept = 1'b0;
      end
    end
  end

  // Count the cuts so far, one per item with a footprint and one for the finish
  int unsigned cuts;

  always_comb begin
    cuts = 32'(finished_q);
    for (int i = 0; i < ITEMS; i++) cuts += 32'(item_kept_q[i]);
  end

  always_comb begin
    pending_kept = (cover_i == reach_q) &&
        (32'(gaps_q) + 32'(gap_valid_o) + 32'(stage_valid_i) <= cuts) &&
        (count_i == GAP_INDEX_W'(32'(gaps_q) + 32'(gap_valid_o)));
    if (gap_valid_o && !(gap_kept(
            SUM_W'(gap_start_o), gap_end
        ) && (SUM_W'(gap_start_o) >= prev_end))) begin
      pending_kept = 1'b0;
    end
    if (stage_valid_i && !(gap_kept(
            SUM_W'(stage_start_i), SUM_W'(stage_end_i)
        ) && (SUM_W'(stage_start_i) >= (gap_valid_o ? gap_end : prev_end)))) begin
      pending_kept = 1'b0;
    end
  end

  `ELW_INVARIANT(state_list_kept, clk_i, rst_ni, stored_kept)
  `ELW_INVARIANT(state_cut_kept, clk_i, rst_ni, pending_kept)

endmodule

`ifndef ELW_FORMAL
bind elw_plc_gaps elw_plc_gaps_props u_gaps_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .limit_i      (limit_i),
    .item_valid_i (item_valid_i),
    .item_start_i (item_start_i),
    .item_end_i   (item_end_i),
    .finish_i     (finish_i),
    .gap_valid_o  (gap_valid_o),
    .gap_index_o  (gap_index_o),
    .gap_start_o  (gap_start_o),
    .gap_length_o (gap_length_o),
    .cover_i      (cover_q),
    .count_i      (count_o),
    .stage_valid_i(stage_valid_q),
    .stage_start_i(stage_start_q),
    .stage_end_i  (stage_end_q)
);
`endif
