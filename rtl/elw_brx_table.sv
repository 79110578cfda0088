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

  // The table is banked so that no address net reaches more than one bank's
  // macros. A read is issued a cycle before it reaches its bank, from an
  // address register of that bank alone.
  localparam int unsigned BANK_DEPTH = 512;
  localparam int unsigned BANKS = TABLE_DEPTH / BANK_DEPTH;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_W = TABLE_ADDR_W - BANK_ADDR_W;

  if (BANKS * BANK_DEPTH != TABLE_DEPTH) begin : g_bank_check
    $error("the expected-arrival table must be a whole number of banks");
  end

  logic [TABLE_ADDR_W-1:0] write_pointer_q;
  logic [TABLE_ADDR_W-1:0] read_pointer_q;
  logic [TABLE_ADDR_W:0] stored_q;
  logic read_issue;
  logic read_request_q;
  logic [BANK_W-1:0] read_bank_q;
  logic read_pending_q;
  logic [BANK_W-1:0] pending_bank_q;
  logic staged_valid_q;
  expect_rec_t staged_q;
  logic [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_level;
  logic prefetch_push_ready;

  assign full_o = (stored_q == (TABLE_ADDR_W + 1)'(TABLE_DEPTH));
  assign read_issue = (stored_q != '0) &&
      (32'(prefetch_level) + 32'(read_request_q) + 32'(read_pending_q) + 32'(staged_valid_q) <
       PREFETCH_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
      read_request_q <= 1'b0;
      read_bank_q <= '0;
      read_pending_q <= 1'b0;
      pending_bank_q <= '0;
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
      read_request_q <= read_issue;
      read_bank_q <= read_pointer_q[TABLE_ADDR_W-1:BANK_ADDR_W];
      read_pending_q <= read_request_q;
      pending_bank_q <= read_bank_q;
      staged_valid_q <= read_pending_q;
    end
  end

  // Table banks
  expect_rec_t bank_data[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_issue && (read_pointer_q[TABLE_ADDR_W-1:BANK_ADDR_W] == BANK_W'(b));
    assign bank_write = store_i && (write_pointer_q[TABLE_ADDR_W-1:BANK_ADDR_W] == BANK_W'(b));

    // Let the bank register the read and its address, one copy per macro row
    elw_ram_1r1w #(
        .WIDTH     ($bits(expect_rec_t)),
        .DEPTH     (BANK_DEPTH),
        .READ_AHEAD(1'b1)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (bank_read),
        .raddr_i(read_pointer_q[BANK_ADDR_W-1:0]),
        .rdata_o(bank_data[b]),
        .write_i(bank_write),
        .waddr_i(write_pointer_q[BANK_ADDR_W-1:0]),
        .wdata_i(record_i)
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      staged_q <= bank_data[pending_bank_q];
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
