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

  // Reset both sides together, so a toggle left high by one side never
  // meets a cleared copy on the other and fires a pulse nobody sent
  logic both_rst_n;
  logic src_rst_n;
  logic dst_rst_n;

  assign both_rst_n = src_rst_ni && dst_rst_ni;

  elw_reset_sync u_src_reset_sync (
      .clk_i (src_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(src_rst_n)
  );

  elw_reset_sync u_dst_reset_sync (
      .clk_i (dst_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(dst_rst_n)
  );

  // Flip the toggle once per source pulse
  logic toggle_q;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      toggle_q <= !toggle_q;
    end
  end

  // Pulse on each change seen in the destination
  logic toggle_sync;
  logic toggle_seen_q;
  logic pulse_q;

  elw_sync_2ff #(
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
      pulse_q <= (toggle_sync != toggle_seen_q);
    end
  end

  assign dst_pulse_o = pulse_q;

  `ELW_ASSERT(pulse_single, dst_clk_i, dst_rst_n && both_rst_n, pulse_q |=> !pulse_q)

endmodule
