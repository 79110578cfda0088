// Single-port RAM wrapper

module elw_ram_1rw #(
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
    input  logic              req_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "elw_assert.svh"

  // Map large arrays onto macros only in the synthesis view
`ifdef ELW_SYNTH_MACROS
  localparam bit MACRO_MAPPED = ON_MACROS || (WIDTH * DEPTH > elw_pkg::RAM_FLOP_MAX_BITS);

  if (MACRO_MAPPED) begin : g_macro
    elw_ram_1rw_tiles #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .write_i(write_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end
`else
  localparam bit MACRO_MAPPED = 1'b0;
`endif

  if (!MACRO_MAPPED) begin : g_array
    // Behavioral array, read data one cycle after the request
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= memory_q[addr_i];
        end
      end
    end
  end

  `ELW_ASSERT(AddressInRange, clk_i, rst_ni, req_i |-> (32'(addr_i) < DEPTH))

endmodule
