// Two-port RAM wrapper

module elw_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  // Behavioral array, read data one cycle after the request
  logic [WIDTH-1:0] memory_q[DEPTH];

  // Return the old word when a read meets a write to the same address
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rdata_o <= memory_q[raddr_i];
    end
    if (write_i) begin
      memory_q[waddr_i] <= wdata_i;
    end
  end

endmodule
