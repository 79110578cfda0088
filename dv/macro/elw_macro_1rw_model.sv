// One-port macro model

module elw_macro_1rw_model #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [  BITS-1:0] wdata_i,
    output logic [  BITS-1:0] rdata_o
);

  `include "elw_assert.svh"

  logic [BITS-1:0] memory_q[WORDS];

  // Store a write
  always_ff @(posedge clk_i) begin
    if (enable_i && write_i) begin
      memory_q[addr_i] <= wdata_i;
    end
  end

  // Drive read data for one cycle only and make it unknown otherwise,
  // because the macro's timing view promises nothing about holding it.
  always_ff @(posedge clk_i) begin
    if (enable_i && !write_i) begin
      rdata_o <= memory_q[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

  `ELW_ASSERT_KNOWN(EnableKnown, clk_i, 1'b1, enable_i)
  `ELW_ASSERT(ControlKnown, clk_i, 1'b1, enable_i |-> !$isunknown({write_i, addr_i}))

endmodule
