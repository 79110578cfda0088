// Pipelined signed multiplier

module elw_cts_multiply #(
    parameter  int unsigned WIDTH     = 33,
    localparam int unsigned LOW_W     = WIDTH / 2,
    localparam int unsigned HIGH_W    = WIDTH - LOW_W,
    localparam int unsigned PART_W    = 2 * HIGH_W,
    localparam int unsigned CROSS_W   = PART_W + 1,
    localparam int unsigned PRODUCT_W = 2 * WIDTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic                        valid_i,
    input  logic signed [    WIDTH-1:0] a_i,
    input  logic signed [    WIDTH-1:0] b_i,
    output logic signed [PRODUCT_W-1:0] product_o
);

  `include "elw_assert.svh"

  logic signed [ PART_W-1:0] a_low;
  logic signed [ PART_W-1:0] a_high;
  logic signed [ PART_W-1:0] b_low;
  logic signed [ PART_W-1:0] b_high;
  logic signed [ PART_W-1:0] low_low_q;
  logic signed [ PART_W-1:0] low_high_q;
  logic signed [ PART_W-1:0] high_low_q;
  logic signed [ PART_W-1:0] high_high_q;
  logic signed [CROSS_W-1:0] cross_q;
  logic signed [ PART_W-1:0] low_q;
  logic signed [ PART_W-1:0] high_q;

  // Split each operand into an unsigned low half and a signed high half
  assign a_low  = PART_W'($signed({1'b0, a_i[LOW_W-1:0]}));
  assign a_high = PART_W'($signed(a_i[WIDTH-1:LOW_W]));
  assign b_low  = PART_W'($signed({1'b0, b_i[LOW_W-1:0]}));
  assign b_high = PART_W'($signed(b_i[WIDTH-1:LOW_W]));

  // Form the four partial products, one 17 by 17 multiply each
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      low_low_q   <= a_low * b_low;
      low_high_q  <= a_low * b_high;
      high_low_q  <= a_high * b_low;
      high_high_q <= a_high * b_high;
    end
  end

  // Add the cross terms
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      cross_q <= CROSS_W'(low_high_q) + CROSS_W'(high_low_q);
      low_q   <= low_low_q;
      high_q  <= high_high_q;
    end
  end

  // Align and add the three terms
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      product_o <= (PRODUCT_W'(high_q) <<< (2 * LOW_W)) + (PRODUCT_W'(cross_q) <<< LOW_W) +
          PRODUCT_W'(low_q);
    end
  end

  `ELW_ASSERT_KNOWN(operands_known, clk_i, rst_ni, {a_i, b_i} & {(2 * WIDTH) {valid_i}})

endmodule
