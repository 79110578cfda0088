// Gap builder

module elw_plc_gaps
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned GAP_DEPTH = PERIODIC_ENTRIES + 3,
    localparam int unsigned GAP_INDEX_W = $clog2(GAP_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // List control
    input logic             clear_i,
    input logic [POS_W-1:0] limit_i,
    input logic [POS_W-1:0] ovh_max_i,

    // Reserved items in start order
    input logic             item_valid_i,
    input logic [POS_W-1:0] item_start_i,
    input logic [POS_W-1:0] item_end_i,
    input logic             finish_i,

    // Gaps in ascending order
    output logic                   gap_valid_o,
    output logic [GAP_INDEX_W-1:0] gap_index_o,
    output logic [      POS_W-1:0] gap_start_o,
    output logic [      POS_W-1:0] gap_length_o,

    // Totals
    output logic [GAP_INDEX_W-1:0] count_o,
    output logic [      POS_W-1:0] words_o,
    output logic [      POS_W-1:0] overhead_o,
    output logic                   overlap_o,
    output logic                   done_o
);

  `include "elw_assert.svh"

  logic [POS_W-1:0] cover_q;
  logic item_used;
  logic cut;
  logic [POS_W-1:0] cut_end;

  logic stage_valid_q;
  logic [POS_W-1:0] stage_start_q;
  logic [POS_W-1:0] stage_end_q;
  logic finish_stage_q;
  logic finish_out_q;

  logic gap_valid_q;
  logic [GAP_INDEX_W-1:0] gap_index_q;
  logic [POS_W-1:0] gap_start_q;
  logic [POS_W-1:0] gap_length_q;
  logic [GAP_INDEX_W-1:0] count_q;
  logic [POS_W-1:0] words_q;
  logic [POS_W-1:0] overhead_q;
  logic overlap_q;
  logic done_q;

  // Cut a gap in front of each item and one at the limit. An empty footprint covers no word.
  assign item_used = item_valid_i && (item_end_i > item_start_i);
  assign cut = (limit_i > cover_q) && (item_used ? (item_start_i > cover_q) : finish_i);
  assign cut_end = (item_used && (item_start_i < limit_i)) ? item_start_i : limit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_q <= '0;
      stage_valid_q <= 1'b0;
      finish_stage_q <= 1'b0;
      finish_out_q <= 1'b0;
      gap_valid_q <= 1'b0;
      gap_index_q <= '0;
      count_q <= '0;
      words_q <= '0;
      overhead_q <= '0;
      overlap_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      cover_q <= '0;
      stage_valid_q <= 1'b0;
      finish_stage_q <= 1'b0;
      finish_out_q <= 1'b0;
      gap_valid_q <= 1'b0;
      gap_index_q <= '0;
      count_q <= '0;
      words_q <= '0;
      overhead_q <= '0;
      overlap_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      stage_valid_q  <= cut;
      finish_stage_q <= finish_i;
      if (item_used) begin
        if (item_end_i > cover_q) begin
          cover_q <= item_end_i;
        end
        if (item_start_i < cover_q) begin
          overlap_q <= 1'b1;
        end
      end

      // Measure the gap
      gap_valid_q  <= stage_valid_q;
      gap_index_q  <= count_q;
      finish_out_q <= finish_stage_q;
      if (stage_valid_q) begin
        count_q <= count_q + 1'b1;
      end

      // Sum the gaps and their split reserve
      if (gap_valid_q) begin
        words_q <= words_q + gap_length_q;
        overhead_q <= overhead_q + ovh_max_i;
      end
      if (finish_out_q) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_start_q <= cover_q;
    stage_end_q   <= cut_end;
    gap_start_q   <= stage_start_q;
    gap_length_q  <= stage_end_q - stage_start_q;
  end

  assign gap_valid_o = gap_valid_q;
  assign gap_index_o = gap_index_q;
  assign gap_start_o = gap_start_q;
  assign gap_length_o = gap_length_q;
  assign count_o = count_q;
  assign words_o = words_q;
  assign overhead_o = overhead_q;
  assign overlap_o = overlap_q;
  assign done_o = done_q;

  // Gap checks
  `ELW_ASSERT_F(gap_not_empty, clk_i, rst_ni, !stage_valid_q || (stage_end_q > stage_start_q))
  `ELW_ASSERT_F(gap_count_bound, clk_i, rst_ni, count_q <= GAP_INDEX_W'(GAP_DEPTH))
  `ELW_ASSERT(gap_inside_limit, clk_i, rst_ni,
              gap_valid_q |-> (gap_start_q + gap_length_q <= limit_i))

endmodule
