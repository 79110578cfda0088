// RAM tile output select

module elw_ram_tile_select
  import elw_ram_macro_pkg::*;
#(
    parameter  int unsigned WIDTH    = 64,
    parameter  int unsigned ROWS     = 1,
    parameter  int unsigned PADDED_W = 64,
    // A read can meet a held write and then takes the buffered word
    parameter  bit          HELD     = 1'b1,
    localparam int unsigned ROW_W    = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                read_i,
    input  logic [   ROW_W-1:0] row_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Without a held write, as in a one-port RAM, the compare and the buffered
    // word are not used. The padding bits of the last column are never read.
    input  logic                collide_i,
    input  logic [   WIDTH-1:0] buffered_i,
    input  logic [PADDED_W-1:0] row_rdata_i[ROWS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [   WIDTH-1:0] rdata_o
);

  `include "elw_assert.svh"

  localparam int unsigned GROUPS = (WIDTH + SELECT_GROUP_BITS - 1) / SELECT_GROUP_BITS;

  // Serve the word read in the cycle after the read, or the buffered word when
  // the read met the held write, and the held word after that, because the
  // macro output is only defined for one cycle. Every select comes from a
  // register, and each group of output bits has its own copy of the select
  // registers. The keep attribute stops synthesis from merging the copies
  // into one flop with a long buffer chain. The selects are reloaded on every
  // edge and need no reset.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned LOW = g * SELECT_GROUP_BITS;
    localparam int unsigned SPAN = (WIDTH - LOW < SELECT_GROUP_BITS) ? WIDTH - LOW : SELECT_GROUP_BITS;

    logic read_q;
    logic [ROW_W-1:0] row_q;
    logic [SPAN-1:0] hold_q;
    logic [SPAN-1:0] fresh_word;
    logic [SPAN-1:0] read_data;

    // Note the read
    (* keep *)
    always_ff @(posedge clk_i) begin
      read_q <= read_i;
    end

    // Track the row
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        row_q <= row_i;
      end
    end

    // Hold the last word
    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= read_data;
      end
    end

    assign fresh_word = row_rdata_i[row_q][LOW+:SPAN];

    // Note the buffer compare
    if (HELD) begin : g_held
      logic collide_q;

      (* keep *)
      always_ff @(posedge clk_i) begin
        collide_q <= collide_i;
      end

      assign read_data = collide_q ? buffered_i[LOW+:SPAN] : fresh_word;
    end else begin : g_direct
      assign read_data = fresh_word;
    end

    assign rdata_o[LOW+:SPAN] = read_q ? read_data : hold_q;
  end

  `ELW_ASSERT(RowInRange, clk_i, rst_ni, read_i |-> (32'(row_i) < ROWS))

endmodule
