// Crossing resets

module elw_crossing_reset (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    output logic src_rst_no,
    output logic src_flush_o,
    output logic src_run_o,
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_rst_no,
    output logic dst_flush_o,
    output logic dst_run_o
);

  // Release each side's reset on its own clock
  elw_reset_sync u_src_reset_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .rst_no(src_rst_no)
  );

  elw_reset_sync u_dst_reset_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .rst_no(dst_rst_no)
  );

  // Pass each reset to the other side as a flush
  logic src_busy;
  logic src_acknowledge;
  logic src_done;
  logic dst_busy;
  logic dst_acknowledge;
  logic dst_done;

  elw_reset_handshake u_src_handshake (
      .clk_i                (src_clk_i),
      .rst_ni               (src_rst_no),
      .partner_busy_i       (dst_busy),
      .partner_acknowledge_i(dst_acknowledge),
      .partner_done_i       (dst_done),
      .busy_o               (src_busy),
      .acknowledge_o        (src_acknowledge),
      .done_o               (src_done),
      .flush_o              (src_flush_o),
      .run_o                (src_run_o)
  );

  elw_reset_handshake u_dst_handshake (
      .clk_i                (dst_clk_i),
      .rst_ni               (dst_rst_no),
      .partner_busy_i       (src_busy),
      .partner_acknowledge_i(src_acknowledge),
      .partner_done_i       (src_done),
      .busy_o               (dst_busy),
      .acknowledge_o        (dst_acknowledge),
      .done_o               (dst_done),
      .flush_o              (dst_flush_o),
      .run_o                (dst_run_o)
  );

endmodule
