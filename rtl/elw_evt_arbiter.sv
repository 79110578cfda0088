// Round-robin arbiter

module elw_evt_arbiter #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] request_i,
    input  logic             advance_i,
    output logic [WIDTH-1:0] grant_o
);

  `include "elw_assert.svh"

  logic [WIDTH-1:0] above_q;
  logic [WIDTH-1:0] masked;

  // Prefer requests above the last grant, then wrap to the lowest one
  assign masked = request_i & above_q;
  assign grant_o = (masked != '0) ? (masked & (~masked + 1'b1)) : (request_i & (~request_i + 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (advance_i && grant_o != '0) begin
      above_q <= ~(grant_o | (grant_o - 1'b1));
    end
  end

  `ELW_ASSERT(grant_onehot, clk_i, rst_ni, $onehot0(grant_o))
  `ELW_ASSERT(grant_requested, clk_i, rst_ni, (grant_o & ~request_i) == '0)

endmodule
