// fakeram7_128x64 model

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  elw_macro_1rw_model #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .clk_i   (clk),
      .enable_i(ce_in),
      .write_i (we_in),
      .addr_i  (addr_in),
      .wdata_i (wd_in),
      .rdata_o (rd_out)
  );

endmodule
