// Asynchronous FIFO

module elw_fifo_async #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH_LOG2 = 4
) (
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [WIDTH-1:0] rd_data_o
);

  `include "elw_assert.svh"

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;

  // Flush both sides on either reset. A side that restarted alone would
  // compare its empty pointer with the stale pointer of its partner, so it
  // would replay old entries or overwrite unread ones. Each side therefore
  // runs from a reset that asserts at once with either pin and releases two
  // of its own cycles after both are high, which puts both pointers back to
  // empty before either side moves again.
  logic both_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;

  assign both_rst_n = wr_rst_ni && rd_rst_ni;

  elw_reset_sync u_wr_reset_sync (
      .clk_i (wr_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(wr_rst_n)
  );

  elw_reset_sync u_rd_reset_sync (
      .clk_i (rd_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(rd_rst_n)
  );

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;

  // Write side
  logic wr_active_q;
  logic [PTR_W-1:0] wr_binary_q;
  logic [PTR_W-1:0] wr_binary_next;
  logic [PTR_W-1:0] rd_gray_sync;
  logic [PTR_W-1:0] rd_binary_sync;
  logic wr_full;
  logic push;

  elw_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_rd_pointer_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_sync)
  );

  assign rd_binary_sync = gray_to_binary(rd_gray_sync);
  assign wr_full = (wr_binary_q - rd_binary_sync) == PTR_W'(DEPTH);
  assign wr_ready_o = wr_active_q && !wr_full;
  assign push = wr_valid_i && wr_ready_o;
  assign wr_binary_next = wr_binary_q + PTR_W'(push);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_active_q <= 1'b0;
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
    end else begin
      wr_active_q <= 1'b1;
      wr_binary_q <= wr_binary_next;
      wr_gray_q   <= wr_binary_next ^ (wr_binary_next >> 1);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      storage_q[wr_binary_q[DEPTH_LOG2-1:0]] <= wr_data_i;
    end
  end

  // Read side
  logic rd_active_q;
  logic [PTR_W-1:0] rd_binary_q;
  logic [PTR_W-1:0] rd_binary_next;
  logic [PTR_W-1:0] wr_gray_sync;
  logic [PTR_W-1:0] wr_binary_sync;
  logic rd_empty;
  logic pop;

  elw_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_wr_pointer_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_sync)
  );

  assign wr_binary_sync = gray_to_binary(wr_gray_sync);
  assign rd_empty = (rd_gray_q == wr_gray_sync);
  assign rd_valid_o = rd_active_q && !rd_empty;
  assign rd_data_o = storage_q[rd_binary_q[DEPTH_LOG2-1:0]];
  assign pop = rd_valid_o && rd_ready_i;
  assign rd_binary_next = rd_binary_q + PTR_W'(pop);

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_active_q <= 1'b0;
      rd_binary_q <= '0;
      rd_gray_q   <= '0;
    end else begin
      rd_active_q <= 1'b1;
      rd_binary_q <= rd_binary_next;
      rd_gray_q   <= rd_binary_next ^ (rd_binary_next >> 1);
    end
  end

  function automatic logic [PTR_W-1:0] gray_to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int i = int'(PTR_W) - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  // Check only while both pins are high, since the synchronized resets start
  // from an unknown value before the first clock edge
  `ELW_ASSERT_F(write_level_in_range, wr_clk_i, wr_rst_n && both_rst_n,
                (wr_binary_q - rd_binary_sync) <= PTR_W'(DEPTH))
  `ELW_ASSERT_F(read_level_in_range, rd_clk_i, rd_rst_n && both_rst_n,
                (wr_binary_sync - rd_binary_q) <= PTR_W'(DEPTH))
  `ELW_ASSERT_STREAM(read_held, rd_clk_i, rd_rst_n && both_rst_n, rd_valid_o, rd_ready_i, rd_data_o)

endmodule
