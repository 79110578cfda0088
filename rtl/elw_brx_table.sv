// Expected-arrival table

module elw_brx_table
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        store_i,
    input  expect_rec_t record_i,
    output logic        full_o,
    output logic        head_valid_o,
    input  logic        head_ready_i,
    output prefetch_t   head_o
);

  `include "elw_assert.svh"

  localparam int unsigned TABLE_DEPTH = EXPECTED_RECORDS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  logic [TABLE_ADDR_W-1:0] write_pointer_q;
  logic [TABLE_ADDR_W-1:0] read_pointer_q;
  logic [TABLE_ADDR_W:0] stored_q;
  logic read_issue;
  logic read_pending_q;
  logic staged_valid_q;
  expect_rec_t table_read;
  expect_rec_t staged_q;
  logic [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_level;
  logic prefetch_push_ready;

  assign full_o = (stored_q == (TABLE_ADDR_W + 1)'(TABLE_DEPTH));
  assign read_issue = (stored_q != '0) &&
      (32'(prefetch_level) + 32'(read_pending_q) + 32'(staged_valid_q) < PREFETCH_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
      staged_valid_q <= 1'b0;
    end else begin
      if (store_i) begin
        write_pointer_q <= (write_pointer_q == TABLE_ADDR_W'(TABLE_DEPTH - 1)) ? '0 :
            write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == TABLE_ADDR_W'(TABLE_DEPTH - 1)) ? '0 :
            read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + (TABLE_ADDR_W + 1)'(store_i) - (TABLE_ADDR_W + 1)'(read_issue);
      read_pending_q <= read_issue;
      staged_valid_q <= read_pending_q;
    end
  end

  elw_ram_1r1w #(
      .WIDTH($bits(expect_rec_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read_issue),
      .raddr_i(read_pointer_q),
      .rdata_o(table_read),
      .write_i(store_i),
      .waddr_i(write_pointer_q),
      .wdata_i(record_i)
  );

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      staged_q <= table_read;
    end
  end

  // Work out the arming word of each record read ahead
  prefetch_t staged_entry;
  logic [7:0] largest_offset;

  always_comb begin
    largest_offset = staged_q.rx_reset_offset;
    if (staged_q.agc_reset_offset > largest_offset) largest_offset = staged_q.agc_reset_offset;
    if (staged_q.cdr_lock_offset > largest_offset) largest_offset = staged_q.cdr_lock_offset;
    staged_entry.record = staged_q;
    staged_entry.lead = (staged_q.kind == EXPECT_BURST) ? largest_offset : '0;
    staged_entry.arm = normalize(staged_q.frame, OFFSET_W'(staged_q.word) -
                                 OFFSET_W'(staged_entry.lead) - OFFSET_W'(ARM_LEAD));
  end

  elw_fifo_sync #(
      .WIDTH($bits(prefetch_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(staged_valid_q),
      .wr_ready_o(prefetch_push_ready),
      .wr_data_i (staged_entry),
      .rd_valid_o(head_valid_o),
      .rd_ready_i(head_ready_i),
      .rd_data_o (head_o),
      .level_o   (prefetch_level)
  );

  `ELW_ASSERT_F(table_in_range, clk_i, rst_ni, stored_q <= (TABLE_ADDR_W + 1)'(TABLE_DEPTH))
  `ELW_ASSERT_F(prefetch_has_room, clk_i, rst_ni, !(staged_valid_q && !prefetch_push_ready))
  `ELW_ASSERT_F(no_store_when_full, clk_i, rst_ni, !(store_i && full_o))

endmodule
