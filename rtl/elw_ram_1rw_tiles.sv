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
  logic [PADDED_W-1:0] row_rdata[ROWS];
  logic read;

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

  // Select the output word
  elw_ram_tile_select #(
      .WIDTH   (WIDTH),
      .ROWS    (ROWS),
      .PADDED_W(PADDED_W),
      .HELD    (1'b0)
  ) u_select (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (read),
      .row_i      (row),
      .collide_i  (1'b0),
      .buffered_i ('0),
      .row_rdata_i(row_rdata),
      .rdata_o    (rdata_o)
  );

  `ELW_ASSERT_KNOWN(RequestKnown, clk_i, rst_ni, req_i)

endmodule
