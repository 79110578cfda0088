// Crossing output steadiness

module elw_crossing_steady_props #(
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

  // Count the edges of the output's own clock, and note its reset between
  // two edges of the partner clock that samples the output. The count wraps
  // only after 256 edges, far beyond the depth of a bounded proof.
  logic [7:0] tick_q;
  logic [7:0] tick_seen_q;
  logic reset_since_q;
  logic valid_seen_q;
  logic [WIDTH-1:0] data_seen_q;
  logic moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  always_ff @(posedge check_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_since_q <= 1'b1;
    end else begin
      reset_since_q <= 1'b0;
    end
  end

  always_ff @(posedge check_clk_i) begin
    tick_seen_q  <= tick_q;
    valid_seen_q <= valid_i;
    data_seen_q  <= data_i;
  end

  // Between two partner edges with no own edge and no own reset, the output
  // holds, and its data holds too while it is valid
  assign moved = (valid_i != valid_seen_q) ||
      ((valid_i || !DATA_WHILE_VALID) && (data_i != data_seen_q));

  `ELW_PROPERTY(output_steady, check_clk_i, rst_ni,
                !((tick_q == tick_seen_q) && !reset_since_q && moved))

endmodule
