// Free-gap list proof harness

module formal_gaps
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned GAP_INDEX_W = $clog2(PERIODIC_ENTRIES + 3)
) (
    input logic clk_i,

    // Free inputs
    input logic             clear_i,
    input logic [POS_W-1:0] limit_i,
    input logic [POS_W-1:0] ovh_max_i,
    input logic             item_valid_i,
    input logic [POS_W-1:0] item_start_i,
    input logic [POS_W-1:0] item_end_i,
    input logic             finish_i
);

  `include "elw_formal.svh"

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Gap builder, with the items of the reserved list free under the rules of its checker
  logic gap_valid;
  logic [GAP_INDEX_W-1:0] gap_index;
  logic [POS_W-1:0] gap_start;
  logic [POS_W-1:0] gap_length;
  logic [GAP_INDEX_W-1:0] gap_count;

  elw_plc_gaps u_gaps (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .limit_i     (limit_i),
      .ovh_max_i   (ovh_max_i),
      .item_valid_i(item_valid_i),
      .item_start_i(item_start_i),
      .item_end_i  (item_end_i),
      .finish_i    (finish_i),
      .gap_valid_o (gap_valid),
      .gap_index_o (gap_index),
      .gap_start_o (gap_start),
      .gap_length_o(gap_length),
      .count_o     (gap_count),
      .words_o     (),
      .overhead_o  (),
      .overlap_o   (),
      .done_o      ()
  );

  // Properties
  elw_plc_gaps_props u_gaps_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear_i),
      .limit_i      (limit_i),
      .item_valid_i (item_valid_i),
      .item_start_i (item_start_i),
      .item_end_i   (item_end_i),
      .finish_i     (finish_i),
      .gap_valid_o  (gap_valid),
      .gap_index_o  (gap_index),
      .gap_start_o  (gap_start),
      .gap_length_o (gap_length),
      .cover_i      (u_gaps.cover_q),
      .count_i      (gap_count),
      .stage_valid_i(u_gaps.stage_valid_q),
      .stage_start_i(u_gaps.stage_start_q),
      .stage_end_i  (u_gaps.stage_end_q)
  );

  // Show a list of three gaps
  cover_third_gap :
  cover property (@(posedge clk_i) rst_n && gap_valid && (gap_index == 2'd2));

endmodule
