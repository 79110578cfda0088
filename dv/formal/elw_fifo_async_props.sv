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
    input logic             wr_flush_i,
    input logic             wr_run_i,
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_valid_o,
    input logic             rd_ready_i,
    input logic [WIDTH-1:0] rd_data_o,
    input logic             rd_flush_i,
    input logic             rd_run_i
`ifdef ELW_FORMAL
    ,
    input logic [DEPTH_LOG2+1:0] watch_index_i
`endif
);

  `include "elw_formal.svh"

  localparam int unsigned COUNT_W = DEPTH_LOG2 + 2;
  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;

  // Count from the last reset or flush of each side. While both sides run,
  // the counts start from the same empty FIFO.
  logic running;
  logic push;
  logic pop;
  logic [COUNT_W-1:0] pushed_q;
  logic [COUNT_W-1:0] popped_q;
  logic [COUNT_W-1:0] level;

  assign running = wr_rst_ni && rd_rst_ni && wr_run_i && rd_run_i;
  assign push = wr_valid_i && wr_ready_o;
  assign pop = rd_valid_o && rd_ready_i;
  assign level = pushed_q - popped_q;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      pushed_q <= '0;
    end else if (wr_flush_i) begin
      pushed_q <= '0;
    end else if (push) begin
      pushed_q <= pushed_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      popped_q <= '0;
    end else if (rd_flush_i) begin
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

  // Take a new watched position with every reset and flush
  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni || wr_flush_i) begin
      watch_index_q <= watch_index_i;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      watch_valid_q <= 1'b0;
    end else if (wr_flush_i) begin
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
  `ELW_PROPERTY(fifo_read_in_order, rd_clk_i, running, !(watch_hit && (rd_data_o != watch_data)))
  `ELW_PROPERTY(fifo_read_written, rd_clk_i, running, !(pop && (level == '0)))
  `ELW_PROPERTY(fifo_level_in_depth, wr_clk_i, running, level <= COUNT_W'(DEPTH))

  // Neither side moves while it does not run
  `ELW_PROPERTY(fifo_quiet_in_handshake, wr_clk_i, wr_rst_ni,
                !((wr_ready_o && !wr_run_i) || (rd_valid_o && !rd_run_i)))

  // Each output moves only at its own clock edge
  elw_steady_props #(
      .WIDTH(WIDTH)
  ) u_read_steady (
      .clk_i      (rd_clk_i),
      .rst_ni     (rd_rst_ni),
      .check_clk_i(wr_clk_i),
      .valid_i    (rd_valid_o),
      .data_i     (rd_data_o)
  );

  elw_steady_props #(
      .WIDTH(1)
  ) u_write_steady (
      .clk_i      (wr_clk_i),
      .rst_ni     (wr_rst_ni),
      .check_clk_i(rd_clk_i),
      .valid_i    (wr_ready_o),
      .data_i     (1'b0)
  );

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
    .wr_flush_i(wr_flush),
    .wr_run_i  (wr_run),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_ni (rd_rst_ni),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .rd_flush_i(rd_flush),
    .rd_run_i  (rd_run)
);
`endif
