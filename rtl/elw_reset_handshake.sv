// Reset handshake, one side of a crossing

module elw_reset_handshake (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic partner_busy_i,
    input  logic partner_acknowledge_i,
    input  logic partner_done_i,
    output logic busy_o,
    output logic acknowledge_o,
    output logic done_o,
    output logic flush_o,
    output logic run_o
);

  // Each side is busy from its own reset until the partner acknowledges it.
  // The partner clears its side of the crossing at each edge at which it
  // sees the busy level and acknowledges until the level falls. A side is
  // done once it sees no handshake from either side, and runs only while
  // both sides are done. A side that resets again before it is done has not
  // run since its last reset, and neither has its partner, so an
  // acknowledge left from that earlier reset finds both sides empty.
  logic busy_q;
  logic acknowledge_q;
  logic done_q;
  logic partner_busy;
  logic partner_acknowledge;
  logic partner_done;

  elw_sync_2ff #(
      .WIDTH(3)
  ) u_partner_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({partner_busy_i, partner_acknowledge_i, partner_done_i}),
      .q_o   ({partner_busy, partner_acknowledge, partner_done})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
      acknowledge_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (partner_acknowledge) begin
        busy_q <= 1'b0;
      end
      acknowledge_q <= partner_busy;
      done_q <= !(busy_q || acknowledge_q || partner_busy || partner_acknowledge);
    end
  end

  assign busy_o = busy_q;
  assign acknowledge_o = acknowledge_q;
  assign done_o = done_q;
  assign flush_o = partner_busy;
  assign run_o = done_q && partner_done && !partner_busy;

endmodule
