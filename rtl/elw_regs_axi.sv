// Register block AXI4-Lite slave

module elw_regs_axi (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    // Access to the register file, held until done
    output logic        access_valid_o,
    output logic        access_write_o,
    output logic [15:0] access_addr_o,
    output logic [31:0] access_wdata_o,
    output logic        access_full_strobe_o,
    input  logic        access_done_i,
    input  logic [ 1:0] access_resp_i,
    input  logic [31:0] access_rdata_i
);

  `include "elw_assert.svh"

  logic        up_q;

  logic        aw_held_q;
  logic [15:0] aw_addr_q;
  logic        w_held_q;
  logic [31:0] w_data_q;
  logic        w_full_strobe_q;
  logic        ar_held_q;
  logic [15:0] ar_addr_q;

  logic        write_busy_q;
  logic        read_busy_q;

  logic        access_valid_q;
  logic        access_write_q;
  logic [15:0] access_addr_q;
  logic [31:0] access_wdata_q;
  logic        access_full_strobe_q;

  logic        bvalid_q;
  logic [ 1:0] bresp_q;
  logic        rvalid_q;
  logic [ 1:0] rresp_q;
  logic [31:0] rdata_q;

  logic        aw_take;
  logic        w_take;
  logic        ar_take;
  logic        select_write;
  logic        select_read;
  logic        b_take;
  logic        r_take;

  // Accept one write and one read at a time
  assign s_axil_awready_o = up_q && !aw_held_q && !write_busy_q;
  assign s_axil_wready_o = up_q && !w_held_q && !write_busy_q;
  assign s_axil_arready_o = up_q && !ar_held_q && !read_busy_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign b_take = bvalid_q && s_axil_bready_i;
  assign r_take = rvalid_q && s_axil_rready_i;

  // Serve a complete write ahead of a read
  assign select_write = !access_valid_q && aw_held_q && w_held_q;
  assign select_read = !access_valid_q && !select_write && ar_held_q;

  // Leave reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Hold address and data channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (select_write) begin
        aw_held_q <= 1'b0;
      end

      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (select_write) begin
        w_held_q <= 1'b0;
      end

      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (select_read) begin
        ar_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_full_strobe_q <= (s_axil_wstrb_i == 4'hF);
    end
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  // Track each direction from address to response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q <= 1'b0;
      read_busy_q  <= 1'b0;
    end else begin
      if (select_write) begin
        write_busy_q <= 1'b1;
      end else if (b_take) begin
        write_busy_q <= 1'b0;
      end

      if (select_read) begin
        read_busy_q <= 1'b1;
      end else if (r_take) begin
        read_busy_q <= 1'b0;
      end
    end
  end

  // Present the selected access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      access_write_q <= 1'b0;
      access_addr_q <= '0;
      access_wdata_q <= '0;
      access_full_strobe_q <= 1'b0;
    end else if (select_write) begin
      access_valid_q <= 1'b1;
      access_write_q <= 1'b1;
      access_addr_q <= aw_addr_q;
      access_wdata_q <= w_data_q;
      access_full_strobe_q <= w_full_strobe_q;
    end else if (select_read) begin
      access_valid_q <= 1'b1;
      access_write_q <= 1'b0;
      access_addr_q <= ar_addr_q;
      access_wdata_q <= '0;
      access_full_strobe_q <= 1'b0;
    end else if (access_done_i) begin
      access_valid_q <= 1'b0;
    end
  end

  assign access_valid_o = access_valid_q;
  assign access_write_o = access_write_q;
  assign access_addr_o = access_addr_q;
  assign access_wdata_o = access_wdata_q;
  assign access_full_strobe_o = access_full_strobe_q;

  // Return responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= '0;
      rvalid_q <= 1'b0;
      rresp_q  <= '0;
      rdata_q  <= '0;
    end else begin
      if (access_done_i && access_write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= access_resp_i;
      end else if (b_take) begin
        bvalid_q <= 1'b0;
      end

      if (access_done_i && !access_write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= access_resp_i;
        rdata_q  <= access_rdata_i;
      end else if (r_take) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = rresp_q;
  assign s_axil_rdata_o  = rdata_q;

  // Protocol checks
  `ELW_ASSERT_STREAM(b_held, clk_i, rst_ni, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ELW_ASSERT_STREAM(r_held, clk_i, rst_ni, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o,
                                                                               s_axil_rdata_o})
  `ELW_ASSERT_F(response_has_write, clk_i, rst_ni, !bvalid_q || write_busy_q)
  `ELW_ASSERT_F(response_has_read, clk_i, rst_ni, !rvalid_q || read_busy_q)
  `ELW_ASSERT_F(
      access_has_owner, clk_i, rst_ni,
      !access_valid_q || (access_write_q ? write_busy_q && !bvalid_q : read_busy_q && !rvalid_q))
  `ELW_ASSERT_F(ready_low_until_up, clk_i, rst_ni,
                up_q || !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o))
  `ELW_ASSERT(done_needs_access, clk_i, rst_ni, access_done_i |-> access_valid_q)
  `ELW_ASSERT_KNOWN(ready_known, clk_i, rst_ni, {s_axil_awready_o, s_axil_wready_o,
                                                 s_axil_arready_o, s_axil_bvalid_o, s_axil_rvalid_o
                    })

endmodule
