// Three-flop synchronizer

module elw_sync_3ff #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Land one cycle after any two-flop synchronizer of the same source domain.
  // A crossing passes state that a partner reset moves in one step through
  // here, so the reset handshake that announces the step always arrives first.
  logic [WIDTH-1:0] sync;
  logic [WIDTH-1:0] late_q;

  elw_sync_2ff #(
      .WIDTH(WIDTH)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      late_q <= sync;
    end
  end

  assign q_o = late_q;

endmodule
