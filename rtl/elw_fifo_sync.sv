// Synchronous FIFO

module elw_fifo_sync #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               wr_valid_i,
    output logic               wr_ready_o,
    input  logic [  WIDTH-1:0] wr_data_i,
    output logic               rd_valid_o,
    input  logic               rd_ready_i,
    output logic [  WIDTH-1:0] rd_data_o,
    output logic [LEVEL_W-1:0] level_o
);

  `include "elw_assert.svh"

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic push;
  logic pop;

  assign wr_ready_o = (level_q != LEVEL_W'(DEPTH)) && !flush_i;
  assign rd_valid_o = (level_q != '0);
  assign rd_data_o = storage_q[read_ptr_q];
  assign level_o = level_q;
  assign push = wr_valid_i && wr_ready_o;
  assign pop = rd_valid_o && rd_ready_i && !flush_i;

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= wr_data_i;
    end
  end

  `ELW_ASSERT_F(level_in_range, clk_i, rst_ni, level_q <= LEVEL_W'(DEPTH))

endmodule
