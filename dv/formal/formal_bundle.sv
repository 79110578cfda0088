// Bundle synchronizer proof harness

module formal_bundle (
    input logic       src_clk_i,
    input logic       src_rst_ni,
    input logic       src_valid_i,
    input logic [3:0] src_data_i,
    input logic       dst_clk_i,
    input logic       dst_rst_ni
);

  localparam int unsigned WIDTH = 4;

  formal_reset_start u_start (
      .clk_i     (src_clk_i),
      .src_rst_ni(src_rst_ni),
      .dst_rst_ni(dst_rst_ni)
  );

  logic src_ready;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;

  elw_sync_bundle #(
      .WIDTH(WIDTH)
  ) u_bundle (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  elw_sync_bundle_props #(
      .WIDTH(WIDTH)
  ) u_props (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_data_i),
      .src_flush_i(u_bundle.src_flush),
      .src_run_i  (u_bundle.src_run),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data),
      .dst_flush_i(u_bundle.dst_flush),
      .dst_run_i  (u_bundle.dst_run)
  );

endmodule
