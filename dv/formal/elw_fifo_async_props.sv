// Asynchronous FIFO properties

module elw_fifo_async_props #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH_LOG2 = 4
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_valid_i,
    input logic             wr_ready_o,
    input logic [WIDTH-1:0] wr_data_i,
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_valid_o,
    input logic             rd_ready_i,
    input logic [WIDTH-1:0] rd_data_o
`ifdef ELW_FORMAL
    ,
    input logic [DEPTH_LOG2+1:0] watch_index_i
`endif
);

  `include "elw_formal.svh"

  localparam int unsigned COUNT_W = DEPTH_LOG2 + 2;
  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;

  // Either reset empties the FIFO, so the counts restart with both
  logic both_rst_n;
  logic push;
  logic pop;
  logic [COUNT_W-1:0] pushed_q;
  logic [COUNT_W-1:0] popped_q;
  logic [COUNT_W-1:0] level;

  assign both_rst_n = wr_rst_ni && rd_rst_ni;
  assign push = wr_valid_i && wr_ready_o;
  assign pop = rd_valid_o && rd_ready_i;
  assign level = pushed_q - popped_q;

  always_ff @(posedge wr_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      pushed_q <= '0;
    end else if (push) begin
      pushed_q <= pushed_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      popped_q <= '0;
    end else if (pop) begin
      popped_q <= popped_q + 1'b1;
    end
  end

  // Keep the record written at the watched position. A proof watches one free position, which
  // stands for every position. A simulation keeps every record of a window far deeper than the
  // FIFO.
  logic watch_hit;
  logic [WIDTH-1:0] watch_data;

`ifdef ELW_FORMAL
  logic [COUNT_W-1:0] watch_index_q;
  logic watch_valid_q;
  logic [WIDTH-1:0] watch_data_q;

  // Take a new watched position with every reset
  always_ff @(posedge wr_clk_i) begin
    if (!both_rst_n) begin
      watch_index_q <= watch_index_i;
    end
  end

  always_ff @(posedge wr_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      watch_valid_q <= 1'b0;
    end else if (push && (pushed_q == watch_index_q)) begin
      watch_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push && (pushed_q == watch_index_q)) begin
      watch_data_q <= wr_data_i;
    end
  end

  assign watch_hit = pop && (popped_q == watch_index_q) && watch_valid_q;
  assign watch_data = watch_data_q;
`else
  localparam int unsigned SHADOW_DEPTH = 1 << COUNT_W;
  logic [WIDTH-1:0] shadow_q[SHADOW_DEPTH];

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      shadow_q[pushed_q] <= wr_data_i;
    end
  end

  assign watch_hit = pop;
  assign watch_data = shadow_q[popped_q];
`endif

  // Nothing lost, duplicated or made up, and the level within the depth
  `ELW_PROPERTY(fifo_read_in_order, rd_clk_i, rd_rst_ni && both_rst_n,
                !(watch_hit && (rd_data_o != watch_data)))
  `ELW_PROPERTY(fifo_read_written, rd_clk_i, rd_rst_ni && both_rst_n, !(pop && (level == '0)))
  `ELW_PROPERTY(fifo_level_in_depth, wr_clk_i, wr_rst_ni && both_rst_n,
                level <= COUNT_W'(DEPTH))

endmodule

`ifndef ELW_FORMAL
bind elw_fifo_async elw_fifo_async_props #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_fifo_props (
    .wr_clk_i  (wr_clk_i),
    .wr_rst_ni (wr_rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_ni (rd_rst_ni),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o)
);
`endif
