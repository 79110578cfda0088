// Division by the frame length

module elw_cts_divide
  import elw_pkg::*;
#(
    parameter  int unsigned STAGES     = 8,
    localparam int unsigned QUOTIENT_W = 2 * STAGES,
    localparam int unsigned DIVIDEND_W = QUOTIENT_W + WORD_W
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic                   valid_i,
    input  logic  [DIVIDEND_W-1:0] dividend_i,
    output logic  [QUOTIENT_W-1:0] quotient_o,
    output word_t                  remainder_o
);

  `include "elw_assert.svh"

  // Each stage compares the remainder with one, two and three times a
  // constant multiple of 48,600 and keeps two quotient bits.
  logic [DIVIDEND_W-1:0] remainder_q[STAGES];
  logic [QUOTIENT_W-1:0] quotient_q [STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned SHIFT = 2 * (STAGES - 1 - s);
    localparam logic [DIVIDEND_W:0] STEP = (DIVIDEND_W + 1)'(WORDS_PER_FRAME) << SHIFT;
    localparam logic [DIVIDEND_W:0] TWO_STEPS = STEP << 1;
    localparam logic [DIVIDEND_W:0] THREE_STEPS = TWO_STEPS + STEP;

    logic [DIVIDEND_W-1:0] remainder_in;
    logic [QUOTIENT_W-1:0] quotient_in;
    logic [  DIVIDEND_W:0] less_one;
    logic [  DIVIDEND_W:0] less_two;
    logic [  DIVIDEND_W:0] less_three;

    if (s == 0) begin : g_first
      assign remainder_in = dividend_i;
      assign quotient_in  = '0;
    end else begin : g_next
      assign remainder_in = remainder_q[s-1];
      assign quotient_in  = quotient_q[s-1];
    end

    // Subtract the three multiples in parallel and keep the largest that fits
    assign less_one   = {1'b0, remainder_in} - STEP;
    assign less_two   = {1'b0, remainder_in} - TWO_STEPS;
    assign less_three = {1'b0, remainder_in} - THREE_STEPS;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (!less_three[DIVIDEND_W]) begin
          remainder_q[s] <= less_three[DIVIDEND_W-1:0];
          quotient_q[s]  <= QUOTIENT_W'({quotient_in, 2'd3});
        end else if (!less_two[DIVIDEND_W]) begin
          remainder_q[s] <= less_two[DIVIDEND_W-1:0];
          quotient_q[s]  <= QUOTIENT_W'({quotient_in, 2'd2});
        end else if (!less_one[DIVIDEND_W]) begin
          remainder_q[s] <= less_one[DIVIDEND_W-1:0];
          quotient_q[s]  <= QUOTIENT_W'({quotient_in, 2'd1});
        end else begin
          remainder_q[s] <= remainder_in;
          quotient_q[s]  <= QUOTIENT_W'({quotient_in, 2'd0});
        end
      end
    end
  end

  assign quotient_o  = quotient_q[STAGES-1];
  assign remainder_o = word_t'(remainder_q[STAGES-1]);

  // Keep each stage's remainder below four steps
  `ELW_ASSERT(dividend_in_range, clk_i, rst_ni,
              valid_i |-> ({1'b0, dividend_i} < (DIVIDEND_W + 1)'(WORDS_PER_FRAME) << QUOTIENT_W))

endmodule
