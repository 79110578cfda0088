// Crossing reset start

module formal_reset_start (
    input logic clk_i,
    input logic src_rst_ni,
    input logic dst_rst_ni
);

  // Start in reset on both sides, then let each reset pin rise and fall on
  // its own at any time
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || (!src_rst_ni && !dst_rst_ni));
  end

endmodule
