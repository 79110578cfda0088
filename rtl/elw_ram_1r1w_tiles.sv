// Two-port RAM macro tiling

module elw_ram_1r1w_tiles
  import elw_ram_macro_pkg::*;
#(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  localparam two_port_macro_e MACRO = pick_two_port(WIDTH, DEPTH);
  localparam macro_shape_t SHAPE = TWO_PORT_SHAPES[MACRO];
  localparam int unsigned WORD_W = SHAPE.words_log2;
  localparam int unsigned BITS = SHAPE.bits;
  localparam int unsigned ROWS = tile_rows(DEPTH, WORD_W);
  localparam int unsigned COLUMNS = tile_columns(WIDTH, BITS);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * BITS;

  logic pending_q;
  logic [ADDR_W-1:0] pending_addr_q;
  logic [WIDTH-1:0] pending_data_q;
  logic [WORD_W-1:0] read_word;
  logic [ROW_W-1:0] read_row;
  logic [WORD_W-1:0] write_word;
  logic [ROW_W-1:0] write_row;
  logic [PADDED_W-1:0] wdata_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  // The padding bits of the last column are written as zero and never read
  logic [PADDED_W-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic collide;
  logic read_q;
  logic collide_q;
  logic [WIDTH-1:0] buffered_q;
  logic [ROW_W-1:0] row_q;
  logic [WIDTH-1:0] hold_q;
  logic [WIDTH-1:0] fresh_word;
  logic [WIDTH-1:0] read_data;

  // Hold each write for one cycle before it reaches the macros. A read of
  // the held word takes the buffer instead. The flag is reloaded on every
  // edge and needs no reset. A stray write in the first cycle after power-up
  // lands before the design has written anything that it reads back.
  always_ff @(posedge clk_i) begin
    pending_q <= write_i;
  end

  // Capture the write
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      pending_addr_q <= waddr_i;
      pending_data_q <= wdata_i;
    end
  end

  // Split both addresses into macro row and word
  if (ROWS > 1) begin : g_rows
    assign read_word  = raddr_i[WORD_W-1:0];
    assign read_row   = raddr_i[ADDR_W-1:WORD_W];
    assign write_word = pending_addr_q[WORD_W-1:0];
    assign write_row  = pending_addr_q[ADDR_W-1:WORD_W];
  end else begin : g_one_row
    assign read_word  = WORD_W'(raddr_i);
    assign read_row   = '0;
    assign write_word = WORD_W'(pending_addr_q);
    assign write_row  = '0;
  end

  assign wdata_padded = PADDED_W'(pending_data_q);
  assign collide = read_i && pending_q && (raddr_i == pending_addr_q);

  // Read every macro in every cycle, so that no read enable waits for the
  // request or the buffer compare. The data of a read that meets the write
  // of its word on the same edge is undefined, and the registered select
  // below serves the buffered word instead.
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      elw_ram_1r1w_macro #(
          .MACRO(MACRO)
      ) u_macro (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .read_i (1'b1),
          .raddr_i(read_word),
          .rdata_o(row_rdata[r][c*BITS+:BITS]),
          .write_i(pending_q && (write_row == ROW_W'(r))),
          .waddr_i(write_word),
          .wdata_i(wdata_padded[c*BITS+:BITS])
      );
    end
  end

  // Note the read and its buffer compare, and keep the buffered word of the
  // read cycle, all reloaded on every edge
  always_ff @(posedge clk_i) begin
    read_q <= read_i;
    collide_q <= collide;
    buffered_q <= pending_data_q;
  end

  // Track the row and hold the last word
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      row_q <= read_row;
    end
    if (read_q) begin
      hold_q <= read_data;
    end
  end

  // Serve the word read in the cycle after the read and the held word after
  // that, because the macro output is only defined for one cycle. Every
  // select comes from a register.
  assign fresh_word = row_rdata[row_q][WIDTH-1:0];
  assign read_data = collide_q ? buffered_q : fresh_word;
  assign rdata_o = read_q ? read_data : hold_q;

  `ELW_ASSERT_KNOWN(ReadKnown, clk_i, rst_ni, read_i)
  `ELW_ASSERT_KNOWN(WriteKnown, clk_i, rst_ni, write_i)

endmodule
