// Reset synchronizer

module elw_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Assert at once, release two cycles after the pin
  logic [1:0] stages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_q <= '0;
    end else begin
      stages_q <= {stages_q[0], 1'b1};
    end
  end

  assign rst_no = stages_q[1];

endmodule
