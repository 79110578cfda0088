// Two-port RAM wrapper

module elw_ram_1r1w #(
    parameter  int unsigned WIDTH      = 64,
    parameter  int unsigned DEPTH      = 1024,
    /* verilator lint_off UNUSEDPARAM */
    // Map onto macros whatever the size. Only the synthesis view reads it.
    parameter  bit          ON_MACROS  = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    // Take read_i and raddr_i one cycle before the read and register them
    // here, so that read data appears two cycles after read_i
    parameter  bit          READ_AHEAD = 1'b0,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  logic read;
  logic [ADDR_W-1:0] raddr;

  // Register an early read
  if (READ_AHEAD) begin : g_ahead
    logic request_q;
    logic [ADDR_W-1:0] address_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q <= 1'b0;
      end else begin
        request_q <= read_i;
      end
    end

    always_ff @(posedge clk_i) begin
      address_q <= raddr_i;
    end

    assign read  = request_q;
    assign raddr = address_q;
  end else begin : g_direct
    assign read  = read_i;
    assign raddr = raddr_i;
  end

  // Map large arrays onto macros only in the synthesis view
`ifdef ELW_SYNTH_MACROS
  localparam bit MACRO_MAPPED = ON_MACROS || (WIDTH * DEPTH > elw_pkg::RAM_FLOP_MAX_BITS);

  if (MACRO_MAPPED) begin : g_macro
    elw_ram_1r1w_tiles #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .READ_AHEAD(READ_AHEAD)
    ) u_tiles (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .read_i       (read),
        .raddr_i      (raddr),
        .macro_raddr_i(raddr_i),
        .rdata_o      (rdata_o),
        .write_i      (write_i),
        .waddr_i      (waddr_i),
        .wdata_i      (wdata_i)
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
      if (read) begin
        rdata_o <= memory_q[raddr];
      end
      if (write_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end
  end

  `ELW_ASSERT(ReadInRange, clk_i, rst_ni, read_i |-> (32'(raddr_i) < DEPTH))
  `ELW_ASSERT(WriteInRange, clk_i, rst_ni, write_i |-> (32'(waddr_i) < DEPTH))

endmodule
