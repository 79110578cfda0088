// Bundle synchronizer properties

module elw_sync_bundle_props #(
    parameter int unsigned WIDTH = 32
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [WIDTH-1:0] src_data_i,
    input logic             src_flush_i,
    input logic             src_run_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o,
    input logic             dst_flush_i,
    input logic             dst_run_i
);

  `include "elw_formal.svh"

  // Count from the last reset or flush of each side, as for the FIFO. The
  // bundle holds one record at a time, so the last one accepted is the one
  // that may arrive.
  logic running;
  logic accept;
  logic [1:0] accepted_q;
  logic [1:0] delivered_q;
  logic [WIDTH-1:0] accepted_data_q;

  assign running = src_rst_ni && dst_rst_ni && src_run_i && dst_run_i;
  assign accept  = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      accepted_q <= '0;
    end else if (src_flush_i) begin
      accepted_q <= '0;
    end else if (accept) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (accept) begin
      accepted_data_q <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      delivered_q <= '0;
    end else if (dst_flush_i) begin
      delivered_q <= '0;
    end else if (dst_valid_o) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  // Each record accepted arrives once, whole and in order, and nothing else
  `ELW_PROPERTY(bundle_delivered_accepted, dst_clk_i, running,
                !(dst_valid_o && (delivered_q == accepted_q)))
  `ELW_PROPERTY(bundle_delivered_whole, dst_clk_i, running,
                !(dst_valid_o && (dst_data_o != accepted_data_q)))
  `ELW_PROPERTY(bundle_one_in_flight, src_clk_i, running, !(accept && (accepted_q != delivered_q)))

  // The source takes nothing while it does not run
  `ELW_PROPERTY(bundle_quiet_in_handshake, src_clk_i, src_rst_ni, !(src_ready_o && !src_run_i))

  // Each output moves only at its own clock edge
  elw_steady_props #(
      .WIDTH           (WIDTH),
      .DATA_WHILE_VALID(1'b0)
  ) u_destination_steady (
      .clk_i      (dst_clk_i),
      .rst_ni     (dst_rst_ni),
      .check_clk_i(src_clk_i),
      .valid_i    (dst_valid_o),
      .data_i     (dst_data_o)
  );

  elw_steady_props #(
      .WIDTH(1)
  ) u_source_steady (
      .clk_i      (src_clk_i),
      .rst_ni     (src_rst_ni),
      .check_clk_i(dst_clk_i),
      .valid_i    (src_ready_o),
      .data_i     (1'b0)
  );

endmodule

`ifndef ELW_FORMAL
bind elw_sync_bundle elw_sync_bundle_props #(
    .WIDTH(WIDTH)
) u_bundle_props (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_i (src_data_i),
    .src_flush_i(src_flush),
    .src_run_i  (src_run),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_ni),
    .dst_valid_o(dst_valid_o),
    .dst_data_o (dst_data_o),
    .dst_flush_i(dst_flush),
    .dst_run_i  (dst_run)
);
`endif
