// fakeram7_256x256 model

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  elw_macro_1rw_model #(
      .WORDS(256),
      .BITS (256)
  ) u_model (
      .clk_i   (clk),
      .enable_i(ce_in),
      .write_i (we_in),
      .addr_i  (addr_in),
      .wdata_i (wd_in),
      .rdata_o (rd_out)
  );

endmodule
