// One-port RAM macro tiling

module elw_ram_1rw_tiles
  import elw_ram_macro_pkg::*;
#(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  localparam one_port_macro_e MACRO = pick_one_port(WIDTH, DEPTH);
  localparam macro_shape_t SHAPE = ONE_PORT_SHAPES[MACRO];
  localparam int unsigned WORD_W = SHAPE.words_log2;
  localparam int unsigned BITS = SHAPE.bits;
  localparam int unsigned ROWS = tile_rows(DEPTH, WORD_W);
  localparam int unsigned COLUMNS = tile_columns(WIDTH, BITS);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * BITS;

  logic [WORD_W-1:0] word;
  logic [ROW_W-1:0] row;
  logic [PADDED_W-1:0] wdata_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  // The padding bits of the last column are written as zero and never read
  logic [PADDED_W-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic read;
  logic fresh_q;
  logic [ROW_W-1:0] row_q;
  logic [WIDTH-1:0] hold_q;
  logic [WIDTH-1:0] fresh_word;

  // Split the address into macro row and word
  if (ROWS > 1) begin : g_rows
    assign word = addr_i[WORD_W-1:0];
    assign row  = addr_i[ADDR_W-1:WORD_W];
  end else begin : g_one_row
    assign word = WORD_W'(addr_i);
    assign row  = '0;
  end

  assign wdata_padded = PADDED_W'(wdata_i);
  assign read = req_i && !write_i;

  // Enable every macro in every cycle, so that no enable waits for the
  // request, and steer a write to its row through the write enable alone
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      elw_ram_1rw_macro #(
          .MACRO(MACRO)
      ) u_macro (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .enable_i(1'b1),
          .write_i (req_i && write_i && (row == ROW_W'(r))),
          .addr_i  (word),
          .wdata_i (wdata_padded[c*BITS+:BITS]),
          .rdata_o (row_rdata[r][c*BITS+:BITS])
      );
    end
  end

  // The wrapper has no reset port. The read flag is reloaded from the
  // request on every edge, so it needs none.
  always_ff @(posedge clk_i) begin
    fresh_q <= read;
  end

  // Track the row and hold the last word
  always_ff @(posedge clk_i) begin
    if (read) begin
      row_q <= row;
    end
    if (fresh_q) begin
      hold_q <= fresh_word;
    end
  end

  // Serve the macro output in the cycle after a read, the held word after
  // that, because the macro output is only defined for one cycle.
  assign fresh_word = row_rdata[row_q][WIDTH-1:0];
  assign rdata_o = fresh_q ? fresh_word : hold_q;

  `ELW_ASSERT_KNOWN(RequestKnown, clk_i, rst_ni, req_i)

endmodule
