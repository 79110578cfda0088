// Two-port RAM macro tiling

module elw_ram_1r1w_tiles
  import elw_ram_macro_pkg::*;
#(
    parameter  int unsigned WIDTH      = 64,
    parameter  int unsigned DEPTH      = 1024,
    parameter  bit          READ_AHEAD = 1'b0,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    // The address that the macro rows take, a cycle ahead of raddr_i when
    // READ_AHEAD is set and raddr_i itself otherwise. Only its word bits are
    // used, because the row select comes from raddr_i.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] macro_raddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  logic [WORD_W-1:0] row_word[ROWS];
  logic pending_q;
  logic [ADDR_W-1:0] pending_addr_q;
  logic [WIDTH-1:0] pending_data_q;
  logic [ROW_W-1:0] read_row;
  logic [WORD_W-1:0] write_word;
  logic [ROW_W-1:0] write_row;
  logic [PADDED_W-1:0] wdata_padded;
  logic [PADDED_W-1:0] row_rdata[ROWS];
  logic collide;
  logic [WIDTH-1:0] buffered_q;

  // Give each macro row its own register of the early address. The keep
  // attribute stops synthesis from merging the copies back into one flop
  // that drives every macro.
  for (genvar r = 0; r < ROWS; r++) begin : g_copy
    if (READ_AHEAD) begin : g_register
      logic [WORD_W-1:0] word_q;

      (* keep *)
      always_ff @(posedge clk_i) begin
        word_q <= WORD_W'(macro_raddr_i);
      end

      assign row_word[r] = word_q;
    end else begin : g_wire
      assign row_word[r] = WORD_W'(macro_raddr_i);
    end
  end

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

  // Split the write address into macro row and word, and find the read row
  if (ROWS > 1) begin : g_rows
    assign read_row   = raddr_i[ADDR_W-1:WORD_W];
    assign write_word = pending_addr_q[WORD_W-1:0];
    assign write_row  = pending_addr_q[ADDR_W-1:WORD_W];
  end else begin : g_one_row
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
          .raddr_i(row_word[r]),
          .rdata_o(row_rdata[r][c*BITS+:BITS]),
          .write_i(pending_q && (write_row == ROW_W'(r))),
          .waddr_i(write_word),
          .wdata_i(wdata_padded[c*BITS+:BITS])
      );
    end
  end

  // Keep the buffered word of the read cycle
  always_ff @(posedge clk_i) begin
    buffered_q <= pending_data_q;
  end

  // Select the output word
  elw_ram_tile_select #(
      .WIDTH   (WIDTH),
      .ROWS    (ROWS),
      .PADDED_W(PADDED_W)
  ) u_select (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (read_i),
      .row_i      (read_row),
      .collide_i  (collide),
      .buffered_i (buffered_q),
      .row_rdata_i(row_rdata),
      .rdata_o    (rdata_o)
  );

  `ELW_ASSERT_KNOWN(ReadKnown, clk_i, rst_ni, read_i)
  `ELW_ASSERT_KNOWN(WriteKnown, clk_i, rst_ni, write_i)

endmodule
