// One-port RAM macro

module elw_ram_1rw_macro
  import elw_ram_macro_pkg::*;
#(
    parameter  one_port_macro_e MACRO  = FAKERAM_256X64,
    localparam int unsigned     ADDR_W = ONE_PORT_SHAPES[MACRO].words_log2,
    localparam int unsigned     BITS   = ONE_PORT_SHAPES[MACRO].bits
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [  BITS-1:0] wdata_i,
    output logic [  BITS-1:0] rdata_o
);

  `include "elw_assert.svh"

  case (MACRO)
    FAKERAM7_128X64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_2048X39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_256X256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_256X32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_256X34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_64X21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_64X25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_64X256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM7_64X28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM_256X128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM_256X64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM_32X46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM_512X8: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM_64X20: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    FAKERAM_64X22: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (clk_i),
          .ce_in  (enable_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endcase

  `ELW_ASSERT_KNOWN(EnableKnown, clk_i, rst_ni, enable_i)

endmodule
