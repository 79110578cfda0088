// Clock gate

module elw_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  // Latch the enable while the clock is low so it cannot cut a high phase
  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i || test_enable_i;
    end
  end

  assign clk_o = clk_i && enable_latched;

endmodule
