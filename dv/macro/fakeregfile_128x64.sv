// fakeregfile_128x64 model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  elw_macro_1r1w_model #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .read_clk_i (rclk),
      .read_i     (ren_in),
      .raddr_i    (raddr_in),
      .rdata_o    (rdata_out),
      .write_clk_i(wclk),
      .write_i    (wen_in),
      .waddr_i    (waddr_in),
      .wdata_i    (wdata_in),
      .wmask_i    (wmask_in)
  );

endmodule
