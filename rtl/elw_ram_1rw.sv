// Single-port RAM wrapper

module elw_ram_1rw #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Behavioral array, read data one cycle after the request
  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= memory_q[addr_i];
      end
    end
  end

endmodule
