// Crossing output steadiness

module elw_steady_props #(
    parameter int unsigned WIDTH = 1,
    parameter bit DATA_WHILE_VALID = 1'b1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             check_clk_i,
    input logic             valid_i,
    input logic [WIDTH-1:0] data_i
);

  `include "elw_formal.svh"

  // Tell whether the output's own clock has risen since the last edge of the
  // partner clock that samples the output. The own side flips a bit at each
  // edge and copies the partner's flip bit, so an odd count shows in the
  // first and any edge after the partner's in the second. An own reset in
  // between is noted too.
  logic tick_q;
  logic check_seen_q;
  logic check_tick_q;
  logic tick_seen_q;
  logic reset_since_q;
  logic own_edge;
  logic valid_seen_q;
  logic [WIDTH-1:0] data_seen_q;
  logic moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= 1'b0;
      check_seen_q <= 1'b0;
    end else begin
      tick_q <= !tick_q;
      check_seen_q <= check_tick_q;
    end
  end

  always_ff @(posedge check_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_tick_q  <= 1'b0;
      tick_seen_q   <= 1'b0;
      reset_since_q <= 1'b1;
    end else begin
      check_tick_q  <= !check_tick_q;
      tick_seen_q   <= tick_q;
      reset_since_q <= 1'b0;
    end
  end

  always_ff @(posedge check_clk_i) begin
    valid_seen_q <= valid_i;
    data_seen_q  <= data_i;
  end

  // Between two partner edges with no own edge and no own reset, the output
  // holds, and its data holds too while it is valid
  assign own_edge = (tick_q != tick_seen_q) || (check_seen_q == check_tick_q);
  assign moved = (valid_i != valid_seen_q) ||
      ((valid_i || !DATA_WHILE_VALID) && (data_i != data_seen_q));

  `ELW_PROPERTY(output_steady, check_clk_i, rst_ni, !(!own_edge && !reset_since_q && moved))

endmodule
