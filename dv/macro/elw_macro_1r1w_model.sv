// Two-port register file model

module elw_macro_1r1w_model #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              read_clk_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [  BITS-1:0] rdata_o,
    input  logic              write_clk_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [  BITS-1:0] wdata_i,
    input  logic [  BITS-1:0] wmask_i
);

  `include "elw_assert.svh"

  logic [BITS-1:0] memory_q[WORDS];
  logic collide;

  // Store the bits that the mask enables
  always_ff @(posedge write_clk_i) begin
    if (write_i) begin
      memory_q[waddr_i] <= (memory_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // Make the read data of a read and a write of one word on the same edge
  // unknown. The wrapper reads every cycle and discards such a read. Both
  // ports share one clock.
  assign collide = read_i && write_i && (raddr_i == waddr_i);

  // Drive read data for one cycle only and make it unknown otherwise
  always_ff @(posedge read_clk_i) begin
    if (read_i && !collide) begin
      rdata_o <= memory_q[raddr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

  `ELW_ASSERT_KNOWN(ReadKnown, read_clk_i, 1'b1, read_i)
  `ELW_ASSERT_KNOWN(WriteKnown, write_clk_i, 1'b1, write_i)

endmodule
