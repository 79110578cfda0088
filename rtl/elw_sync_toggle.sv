// Pulse synchronizer

module elw_sync_toggle (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  `include "elw_assert.svh"

  // Clear the toggle on both sides after a reset of either one
  logic src_rst_n;
  logic src_flush;
  logic src_run;
  logic dst_rst_n;
  logic dst_run;

  /* verilator lint_off PINCONNECTEMPTY */
  elw_crossing_reset u_crossing_reset (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_rst_no (src_rst_n),
      .src_flush_o(src_flush),
      .src_run_o  (src_run),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_rst_no (dst_rst_n),
      .dst_flush_o(),
      .dst_run_o  (dst_run)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Flip the toggle once per source pulse
  logic toggle_q;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      toggle_q <= 1'b0;
    end else if (src_flush) begin
      toggle_q <= 1'b0;
    end else if (src_pulse_i && src_run) begin
      toggle_q <= !toggle_q;
    end
  end

  // Pulse on each change seen in the destination. A source reset clears the
  // toggle at once, so the toggle crosses one cycle behind the handshake and
  // the destination stops before it sees that change.
  logic toggle_sync;
  logic toggle_seen_q;
  logic pulse_q;

  elw_sync_3ff #(
      .WIDTH(1)
  ) u_toggle_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   (toggle_q),
      .q_o   (toggle_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      toggle_seen_q <= 1'b0;
      pulse_q <= 1'b0;
    end else begin
      toggle_seen_q <= toggle_sync;
      pulse_q <= dst_run && (toggle_sync != toggle_seen_q);
    end
  end

  assign dst_pulse_o = pulse_q;

  `ELW_ASSERT(pulse_single, dst_clk_i, dst_rst_ni && dst_rst_n, pulse_q |=> !pulse_q)

endmodule
