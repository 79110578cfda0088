// Host table bus requester

module elw_regs_bus
  import elw_pkg::*;
#(
    localparam int unsigned PORT_W = $clog2(TABLE_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Request from the register block
    input  logic                    issue_i,
    input  table_req_t              request_i,
    input  logic       [PORT_W-1:0] port_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic                    ok_o,
    output logic       [      31:0] rdata_o,

    // Table bus
    output table_req_t table_req_o,
    input  table_rsp_t table_rsp_i[TABLE_PORTS]
);

  `include "elw_assert.svh"

  // A hung owner is given up on after this many cycles, so it never hangs the host bus
  localparam int unsigned TABLE_TIMEOUT = 4096;

  table_req_t                             request_q;
  logic       [               PORT_W-1:0] port_q;
  logic       [$clog2(TABLE_TIMEOUT)-1:0] wait_count_q;
  logic                                   ack;
  logic                                   timeout;

  assign ack = request_q.valid && table_rsp_i[port_q].ack;
  assign timeout = request_q.valid && !ack && (wait_count_q == '1);

  // Hold the request until its owner acknowledges or the wait runs out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      port_q <= '0;
      wait_count_q <= '0;
    end else if (!request_q.valid) begin
      if (issue_i) begin
        request_q <= request_i;
        request_q.valid <= 1'b1;
        port_q <= port_i;
        wait_count_q <= '0;
      end
    end else if (ack || timeout) begin
      request_q.valid <= 1'b0;
    end else begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  assign table_req_o = request_q;
  assign busy_o = request_q.valid;
  assign done_o = ack || timeout;
  assign ok_o = ack && !table_rsp_i[port_q].refused;
  assign rdata_o = table_rsp_i[port_q].rdata;

  // Bus checks
  `ELW_ASSERT(request_held, clk_i, rst_ni,
              request_q.valid && !ack && !timeout |=> request_q.valid && $stable(request_q))
  `ELW_ASSERT(issue_when_idle, clk_i, rst_ni, issue_i |-> !request_q.valid)
  `ELW_ASSERT_F(port_in_range, clk_i, rst_ni, 32'(port_q) < TABLE_PORTS)
  `ELW_ASSERT_KNOWN(request_known, clk_i, rst_ni, request_q.valid)

endmodule
