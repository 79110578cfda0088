// Receiver result crossing for layout

module elw_rx_fifo
  import elw_pkg::*;
(
    input  logic      clk_word_i,
    input  logic      rst_word_ni,
    input  logic      word_valid_i,
    output logic      word_ready_o,
    input  rx_event_t word_data_i,
    input  logic      clk_core_i,
    input  logic      rst_core_ni,
    output logic      core_valid_o,
    output rx_event_t core_data_o
);

  // Match u_rx_fifo of elw_top, which always reads
  elw_fifo_async #(
      .WIDTH     ($bits(rx_event_t)),
      .DEPTH_LOG2($clog2(CROSSING_FIFO_DEPTH))
  ) u_rx_fifo (
      .wr_clk_i  (clk_word_i),
      .wr_rst_ni (rst_word_ni),
      .wr_valid_i(word_valid_i),
      .wr_ready_o(word_ready_o),
      .wr_data_i (word_data_i),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(core_valid_o),
      .rd_ready_i(1'b1),
      .rd_data_o (core_data_o)
  );

endmodule
