// Asynchronous FIFO proof harness

module formal_fifo (
    input logic       wr_clk_i,
    input logic       wr_rst_ni,
    input logic       wr_valid_i,
    input logic [3:0] wr_data_i,
    input logic       rd_clk_i,
    input logic       rd_rst_ni,
    input logic       rd_ready_i,
    input logic [3:0] watch_index_i
);

  localparam int unsigned WIDTH = 4;
  localparam int unsigned DEPTH_LOG2 = 2;

  formal_reset_start u_start (
      .clk_i     (wr_clk_i),
      .src_rst_ni(wr_rst_ni),
      .dst_rst_ni(rd_rst_ni)
  );

  logic wr_ready;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;

  elw_fifo_async #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  elw_fifo_async_props #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_props (
      .wr_clk_i     (wr_clk_i),
      .wr_rst_ni    (wr_rst_ni),
      .wr_valid_i   (wr_valid_i),
      .wr_ready_o   (wr_ready),
      .wr_data_i    (wr_data_i),
      .wr_flush_i   (u_fifo.wr_flush),
      .wr_run_i     (u_fifo.wr_run),
      .rd_clk_i     (rd_clk_i),
      .rd_rst_ni    (rd_rst_ni),
      .rd_valid_o   (rd_valid),
      .rd_ready_i   (rd_ready_i),
      .rd_data_o    (rd_data),
      .rd_flush_i   (u_fifo.rd_flush),
      .rd_run_i     (u_fifo.rd_run),
      .watch_index_i(watch_index_i)
  );

endmodule
