// Data bundle synchronizer

module elw_sync_bundle #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  `include "elw_assert.svh"

  // Drop the record in flight after a reset of either side, and restart the
  // request and acknowledge from idle before either side moves again
  logic src_rst_n;
  logic src_flush;
  logic src_run;
  logic dst_rst_n;
  logic dst_flush;
  logic dst_run;

  elw_crossing_reset u_crossing_reset (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_rst_no (src_rst_n),
      .src_flush_o(src_flush),
      .src_run_o  (src_run),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_rst_no (dst_rst_n),
      .dst_flush_o(dst_flush),
      .dst_run_o  (dst_run)
  );

  // Hold the data from the request until the acknowledge has returned low
  logic request_q;
  logic [WIDTH-1:0] src_data_q;
  logic acknowledge_q;
  logic acknowledge_sync;
  logic src_accept;

  assign src_ready_o = src_run && !request_q && !acknowledge_sync;
  assign src_accept  = src_valid_i && src_ready_o;

  elw_sync_2ff #(
      .WIDTH(1)
  ) u_acknowledge_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_n),
      .d_i   (acknowledge_q),
      .q_o   (acknowledge_sync)
  );

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      request_q <= 1'b0;
    end else if (src_flush) begin
      request_q <= 1'b0;
    end else if (src_accept) begin
      request_q <= 1'b1;
    end else if (request_q && acknowledge_sync) begin
      request_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  // Capture on the rising request and answer with its level. Update the
  // answer only while the destination runs, so a request made before the
  // handshake has finished waits for it, and a pause of the handshake
  // captures nothing twice.
  logic request_sync;
  logic capture;
  logic dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  elw_sync_2ff #(
      .WIDTH(1)
  ) u_request_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   (request_q),
      .q_o   (request_sync)
  );

  assign capture = dst_run && request_sync && !acknowledge_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      acknowledge_q <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_data_q <= '0;
    end else begin
      if (dst_flush) begin
        acknowledge_q <= 1'b0;
      end else if (dst_run) begin
        acknowledge_q <= request_sync;
      end
      dst_valid_q <= capture;
      if (capture) begin
        dst_data_q <= src_data_q;
      end
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  `ELW_ASSERT(source_data_held, src_clk_i, src_rst_ni && src_rst_n, request_q |=> $stable
                                                                    (src_data_q))
  `ELW_ASSERT(destination_pulse, dst_clk_i, dst_rst_ni && dst_rst_n, dst_valid_q |=> !dst_valid_q)

endmodule
