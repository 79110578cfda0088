// fakeram_64x22 model

module fakeram_64x22 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [21:0] wd_in,
    output logic [21:0] rd_out
);

  elw_macro_1rw_model #(
      .WORDS(64),
      .BITS (22)
  ) u_model (
      .clk_i   (clk),
      .enable_i(ce_in),
      .write_i (we_in),
      .addr_i  (addr_in),
      .wdata_i (wd_in),
      .rdata_o (rd_out)
  );

endmodule
