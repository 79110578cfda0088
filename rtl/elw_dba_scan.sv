// Allocator round scanner

module elw_dba_scan
  import elw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P)
) (
    input logic clk_i,
    input logic rst_ni,

    // Build abort
    input logic abort_i,

    // Active bitmaps, one per round tier
    input logic               clear_i,
    input logic               update_valid_i,
    input logic               update_set_i,
    input logic               update_tier_i,
    input logic [INDEX_W-1:0] update_queue_i,

    // Round start
    input logic               start_i,
    input logic               start_tier_i,
    input logic [INDEX_W-1:0] start_queue_i,

    // Queues of the round in visiting order
    output logic               issue_o,
    output logic [INDEX_W-1:0] issue_queue_o,
    output logic               busy_o
);

  `include "elw_assert.svh"

  localparam int unsigned GROUP_W = (NUM_QUEUES_P < 32) ? NUM_QUEUES_P : 32;
  localparam int unsigned NUM_GROUPS = NUM_QUEUES_P / GROUP_W;
  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned BIT_W = $clog2(GROUP_W);
  localparam int unsigned LOADS_W = $clog2(NUM_GROUPS + 1);

  logic [NUM_QUEUES_P-1:0] active_q[2];

  logic busy_q;
  logic issue_q;
  logic [INDEX_W-1:0] issue_queue_q;
  logic [INDEX_W-1:0] lowest_queue;
  logic tier_q;
  logic [GROUP_INDEX_W-1:0] group_q;
  logic [GROUP_W-1:0] word_q;
  logic [LOADS_W-1:0] loads_q;
  logic [GROUP_W-1:0] low_mask_q;

  logic [GROUP_INDEX_W-1:0] start_group;
  logic [BIT_W-1:0] start_bit;
  logic [GROUP_W-1:0] start_low_mask;
  logic [GROUP_W-1:0] lowest;
  logic [GROUP_W-1:0] remaining;
  logic [BIT_W-1:0] lowest_index;
  logic [GROUP_INDEX_W-1:0] next_group;
  logic [GROUP_W-1:0] next_word;
  logic advance;

  // Split the start queue into group and bit
  if (NUM_GROUPS > 1) begin : g_groups
    assign start_group  = start_queue_i[INDEX_W-1:BIT_W];
    assign next_group   = group_q + 1'b1;
    assign lowest_queue = {group_q, lowest_index};
  end else begin : g_one_group
    assign start_group  = '0;
    assign next_group   = '0;
    assign lowest_queue = lowest_index;
  end

  assign start_bit = start_queue_i[BIT_W-1:0];
  assign start_low_mask = (GROUP_W'(1) << start_bit) - 1'b1;

  // Take the lowest queue left in the loaded group
  assign lowest = word_q & (~word_q + 1'b1);
  assign remaining = word_q & ~lowest;

  always_comb begin
    lowest_index = '0;
    for (int b = 0; b < GROUP_W; b++) begin
      if (lowest[b]) begin
        lowest_index = BIT_W'(b);
      end
    end
  end

  // Load the next group, keeping only the queues below the start on the final wrap
  assign next_word = active_q[tier_q][next_group*GROUP_W+:GROUP_W] &
      ((loads_q == LOADS_W'(1)) ? low_mask_q : '1);
  assign advance = busy_q && (remaining == '0);

  // Register the issue, because it addresses the state RAMs and fans out to their tiles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_queue_q <= '0;
    end else begin
      issue_q <= busy_q && (word_q != '0) && !abort_i;
      issue_queue_q <= lowest_queue;
    end
  end

  assign issue_o = issue_q;
  assign issue_queue_o = issue_queue_q;
  assign busy_o = busy_q || issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      tier_q <= 1'b0;
      group_q <= '0;
      word_q <= '0;
      loads_q <= '0;
      low_mask_q <= '0;
    end else if (abort_i) begin
      busy_q <= 1'b0;
      word_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      tier_q <= start_tier_i;
      group_q <= start_group;
      word_q <= active_q[start_tier_i][start_group*GROUP_W+:GROUP_W] & ~start_low_mask;
      loads_q <= LOADS_W'(NUM_GROUPS);
      low_mask_q <= start_low_mask;
    end else if (advance) begin
      if (loads_q == '0) begin
        busy_q <= 1'b0;
        word_q <= '0;
      end else begin
        group_q <= next_group;
        word_q  <= next_word;
        loads_q <= loads_q - 1'b1;
      end
    end else if (busy_q) begin
      word_q <= remaining;
    end
  end

  // Update the active bitmaps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q[0] <= '0;
      active_q[1] <= '0;
    end else if (clear_i) begin
      active_q[0] <= '0;
      active_q[1] <= '0;
    end else if (update_valid_i) begin
      active_q[update_tier_i][update_queue_i] <= update_set_i;
    end
  end

  `ELW_ASSERT(start_when_idle, clk_i, rst_ni, start_i |-> !busy_o)
  `ELW_ASSERT(set_when_idle, clk_i, rst_ni, (update_valid_i && update_set_i) |-> !busy_q)
  `ELW_ASSERT(clear_when_idle, clk_i, rst_ni, clear_i |-> !(busy_q || update_valid_i))
  `ELW_ASSERT_F(word_empty_when_idle, clk_i, rst_ni, busy_q || (word_q == '0))
  `ELW_ASSERT_F(group_in_range, clk_i, rst_ni, 32'(group_q) < NUM_GROUPS)
  `ELW_ASSERT_KNOWN(issue_known, clk_i, rst_ni, issue_o)

endmodule
