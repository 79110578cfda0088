// Update queue in RAM

module elw_rng_queue #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Write side, pushed only while not full
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             full_o,
    output logic             empty_o,

    // Head register
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_o,
    input  logic             pop_i
);

  `include "elw_assert.svh"

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] stored_q;
  logic [LEVEL_W-1:0] total_q;
  logic               inflight_q;
  logic               head_valid_q;
  logic [  WIDTH-1:0] head_q;
  logic [  WIDTH-1:0] read_data;
  logic               refill;

  assign full_o = (total_q == LEVEL_W'(DEPTH));
  assign empty_o = (total_q == '0);
  assign refill = (!head_valid_q || pop_i) && !inflight_q && (stored_q != '0);
  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  elw_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (refill),
      .raddr_i(read_ptr_q),
      .rdata_o(read_data),
      .write_i(push_i),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i)
  );

  // Move pointers and fill the head from RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      total_q <= '0;
      inflight_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      total_q <= '0;
      inflight_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      inflight_q <= refill;
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (refill) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + LEVEL_W'(push_i) - LEVEL_W'(refill);
      total_q  <= total_q + LEVEL_W'(push_i) - LEVEL_W'(pop_i && head_valid_q);
      if (inflight_q) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      head_q <= read_data;
    end
  end

  `ELW_ASSERT(push_with_room, clk_i, rst_ni, (push_i && !clear_i) |-> !full_o)
  `ELW_ASSERT(pop_with_head, clk_i, rst_ni, pop_i |-> head_valid_q)
  `ELW_ASSERT_F(levels_agree, clk_i, rst_ni,
                total_q == stored_q + LEVEL_W'(inflight_q) + LEVEL_W'(head_valid_q))

endmodule
