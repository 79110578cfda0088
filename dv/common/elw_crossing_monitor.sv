// Clock-crossing output monitor

package elw_crossing_monitor_pkg;
  int unsigned failures = 0;
endpackage

module elw_crossing_monitor #(
    parameter int unsigned WIDTH = 1,
    parameter bit DATA_WHILE_VALID = 1'b1,
    parameter string VALID_NAME = "valid",
    parameter string DATA_NAME = "data"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic [WIDTH-1:0] data_i
);
  timeunit 1ps; timeprecision 1ps;

  time edge_time = '1;
  bit  reset_seen = 1'b0;

  // Note the time of each edge of the domain's clock and its first reset
  always @(posedge clk_i) edge_time = $time;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen = 1'b1;
  end

  // Fail on a change between edges while the domain is out of reset
  function automatic void check_change(string what);
    if (rst_ni === 1'b1 && reset_seen && $time != edge_time) begin
      elw_crossing_monitor_pkg::failures++;
      $error("%m: %s changed at %0t ps, between edges of its own clock (last edge %0t ps)", what,
             $time, edge_time);
    end
  endfunction

  always @(valid_i) check_change(VALID_NAME);

  always @(data_i) begin
    if (!DATA_WHILE_VALID || valid_i) check_change(DATA_NAME);
  end

endmodule

// Watch every output that a running domain samples, in every crossing

bind elw_fifo_async elw_crossing_monitor #(
    .WIDTH(WIDTH),
    .VALID_NAME("rd_valid_o"),
    .DATA_NAME("rd_data_o")
) u_read_monitor (
    .clk_i  (rd_clk_i),
    .rst_ni (rd_rst_ni),
    .valid_i(rd_valid_o),
    .data_i (rd_data_o)
);

bind elw_fifo_async elw_crossing_monitor #(
    .VALID_NAME("wr_ready_o")
) u_write_monitor (
    .clk_i  (wr_clk_i),
    .rst_ni (wr_rst_ni),
    .valid_i(wr_ready_o),
    .data_i (1'b0)
);

bind elw_sync_bundle elw_crossing_monitor #(
    .WIDTH           (WIDTH),
    .DATA_WHILE_VALID(1'b0),
    .VALID_NAME      ("dst_valid_o"),
    .DATA_NAME       ("dst_data_o")
) u_destination_monitor (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .valid_i(dst_valid_o),
    .data_i (dst_data_o)
);

bind elw_sync_bundle elw_crossing_monitor #(
    .VALID_NAME("src_ready_o")
) u_source_monitor (
    .clk_i  (src_clk_i),
    .rst_ni (src_rst_ni),
    .valid_i(src_ready_o),
    .data_i (1'b0)
);

bind elw_sync_toggle elw_crossing_monitor #(
    .VALID_NAME("dst_pulse_o")
) u_pulse_monitor (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .valid_i(dst_pulse_o),
    .data_i (1'b0)
);
