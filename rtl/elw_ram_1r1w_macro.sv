// Two-port register file macro

module elw_ram_1r1w_macro
  import elw_ram_macro_pkg::*;
#(
    parameter  two_port_macro_e MACRO  = FAKEREGFILE_128X64,
    localparam int unsigned     ADDR_W = TWO_PORT_SHAPES   [MACRO].words_log2,
    localparam int unsigned     BITS   = TWO_PORT_SHAPES   [MACRO].bits
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [  BITS-1:0] rdata_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [  BITS-1:0] wdata_i
);

  `include "elw_assert.svh"

  // Both ports share the core or word clock of the wrapper, and every write
  // is a full word, so the mask enables all bits.
  case (MACRO)
    FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (write_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({BITS{1'b1}})
      );
    end
    FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (write_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({BITS{1'b1}})
      );
    end
    FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (write_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({BITS{1'b1}})
      );
    end
  endcase

  `ELW_ASSERT_KNOWN(ReadKnown, clk_i, rst_ni, read_i)
  `ELW_ASSERT_KNOWN(WriteKnown, clk_i, rst_ni, write_i)

endmodule
