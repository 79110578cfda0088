// Two-port RAM wrapper

module elw_ram_1r1w #(
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned DEPTH     = 1024,
    /* verilator lint_off UNUSEDPARAM */
    // Map onto macros whatever the size. Only the synthesis view reads it.
    parameter  bit          ON_MACROS = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  `include "elw_assert.svh"

  // Map large arrays onto macros only in the synthesis view
`ifdef ELW_SYNTH_MACROS
  localparam bit MACRO_MAPPED = ON_MACROS || (WIDTH * DEPTH > elw_ram_macro_pkg::FLOP_MAX_BITS);

  if (MACRO_MAPPED) begin : g_macro
    elw_ram_1r1w_tiles #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (read_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o),
        .write_i(write_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i)
    );
  end
`else
  localparam bit MACRO_MAPPED = 1'b0;
`endif

  if (!MACRO_MAPPED) begin : g_array
    // Behavioral array, read data one cycle after the request
    logic [WIDTH-1:0] memory_q[DEPTH];

    // Return the old word when a read meets a write to the same address
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_o <= memory_q[raddr_i];
      end
      if (write_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end
  end

  `ELW_ASSERT(ReadInRange, clk_i, rst_ni, read_i |-> (32'(raddr_i) < DEPTH))
  `ELW_ASSERT(WriteInRange, clk_i, rst_ni, write_i |-> (32'(waddr_i) < DEPTH))

endmodule
