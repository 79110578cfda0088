// Expected-arrival crossing for layout

module elw_expect_fifo
  import elw_pkg::*;
(
    input  logic        clk_core_i,
    input  logic        rst_core_ni,
    input  logic        core_valid_i,
    output logic        core_ready_o,
    input  expect_rec_t core_data_i,
    input  logic        clk_word_i,
    input  logic        rst_word_ni,
    output logic        word_valid_o,
    input  logic        word_ready_i,
    output expect_rec_t word_data_o
);

  // Match u_expect_fifo of elw_top
  elw_fifo_async #(
      .WIDTH     ($bits(expect_rec_t)),
      .DEPTH_LOG2($clog2(CROSSING_FIFO_DEPTH))
  ) u_expect_fifo (
      .wr_clk_i  (clk_core_i),
      .wr_rst_ni (rst_core_ni),
      .wr_valid_i(core_valid_i),
      .wr_ready_o(core_ready_o),
      .wr_data_i (core_data_i),
      .rd_clk_i  (clk_word_i),
      .rd_rst_ni (rst_word_ni),
      .rd_valid_o(word_valid_o),
      .rd_ready_i(word_ready_i),
      .rd_data_o (word_data_o)
  );

endmodule
