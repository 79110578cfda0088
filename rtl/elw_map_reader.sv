// Map buffer reader

module elw_map_reader
  import elw_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = $clog2(MAP_RECORDS),
    localparam int unsigned COUNT_W = $clog2(MAP_RECORDS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass control
    input  logic               start_i,
    input  logic [COUNT_W-1:0] count_i,
    input  logic               flush_i,
    output logic               busy_o,

    // Buffer read port
    output logic                    ram_read_o,
    output logic       [ADDR_W-1:0] ram_address_o,
    input  map_entry_t              ram_data_i,

    // Entries in buffer order
    output logic       valid_o,
    input  logic       ready_i,
    output map_entry_t data_o,
    output logic       last_o
);

  `include "elw_assert.svh"

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] remaining_q;
  logic [ ADDR_W-1:0] address_q;
  logic               inflight_q;
  logic               inflight_last_q;
  logic               issue;
  logic [LEVEL_W-1:0] level;
  logic               fifo_ready;

  // Issue a read while the FIFO can take every read in flight. A read issued
  // in a flush cycle is dropped with the flush, so the issue does not wait for
  // the flush, which arrives late in the cycle.
  assign issue = (remaining_q != '0) &&
      ((LEVEL_W + 1)'(level) + (LEVEL_W + 1)'(inflight_q) < (LEVEL_W + 1)'(DEPTH));

  assign ram_read_o = issue;
  assign ram_address_o = address_q;
  assign busy_o = (remaining_q != '0) || inflight_q || valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      address_q <= '0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
    end else if (flush_i) begin
      remaining_q <= '0;
      address_q <= '0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q <= issue;
      inflight_last_q <= issue && (remaining_q == COUNT_W'(1));
      if (start_i) begin
        remaining_q <= count_i;
        address_q   <= '0;
      end else if (issue) begin
        remaining_q <= remaining_q - 1'b1;
        address_q   <= address_q + 1'b1;
      end
    end
  end

  // Entry FIFO
  elw_fifo_sync #(
      .WIDTH($bits(map_entry_t) + 1),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .wr_valid_i(inflight_q),
      .wr_ready_o(fifo_ready),
      .wr_data_i ({inflight_last_q, ram_data_i}),
      .rd_valid_o(valid_o),
      .rd_ready_i(ready_i),
      .rd_data_o ({last_o, data_o}),
      .level_o   (level)
  );

  `ELW_ASSERT(start_when_idle, clk_i, rst_ni, start_i |-> !busy_o)
  `ELW_ASSERT(no_fifo_overflow, clk_i, rst_ni, (inflight_q && !flush_i) |-> fifo_ready)

endmodule
