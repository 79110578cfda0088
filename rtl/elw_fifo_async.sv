// Asynchronous FIFO

module elw_fifo_async #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH_LOG2 = 4
) (
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [WIDTH-1:0] rd_data_o
);

  `include "elw_assert.svh"

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;

  // Empty both sides after a reset of either one. A side clears its pointer
  // at each own edge at which it sees its partner busy, and neither side
  // moves again until the handshake has finished on both.
  logic wr_rst_n;
  logic wr_flush;
  logic wr_run;
  logic rd_rst_n;
  logic rd_flush;
  logic rd_run;

  elw_crossing_reset u_crossing_reset (
      .src_clk_i  (wr_clk_i),
      .src_rst_ni (wr_rst_ni),
      .src_rst_no (wr_rst_n),
      .src_flush_o(wr_flush),
      .src_run_o  (wr_run),
      .dst_clk_i  (rd_clk_i),
      .dst_rst_ni (rd_rst_ni),
      .dst_rst_no (rd_rst_n),
      .dst_flush_o(rd_flush),
      .dst_run_o  (rd_run)
  );

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;

  // Write side. A reset of the read side moves its pointer to zero at once,
  // many bits in one step, so the pointer crosses one cycle behind the
  // handshake and the flush stops the writer before the step arrives.
  logic [PTR_W-1:0] wr_binary_q;
  logic [PTR_W-1:0] wr_binary_next;
  logic [PTR_W-1:0] rd_gray_sync;
  logic [PTR_W-1:0] rd_binary_sync;
  logic wr_full;
  logic push;

  elw_sync_3ff #(
      .WIDTH(PTR_W)
  ) u_rd_pointer_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_sync)
  );

  assign rd_binary_sync = gray_to_binary(rd_gray_sync);
  assign wr_full = (wr_binary_q - rd_binary_sync) == PTR_W'(DEPTH);
  assign wr_ready_o = wr_run && !wr_full;
  assign push = wr_valid_i && wr_ready_o;
  assign wr_binary_next = wr_flush ? '0 : wr_binary_q + PTR_W'(push);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
    end else begin
      wr_binary_q <= wr_binary_next;
      wr_gray_q   <= wr_binary_next ^ (wr_binary_next >> 1);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      storage_q[wr_binary_q[DEPTH_LOG2-1:0]] <= wr_data_i;
    end
  end

  // Read side
  logic [PTR_W-1:0] rd_binary_q;
  logic [PTR_W-1:0] rd_binary_next;
  logic [PTR_W-1:0] wr_gray_sync;
  logic [PTR_W-1:0] wr_binary_sync;
  logic rd_empty;
  logic pop;

  elw_sync_3ff #(
      .WIDTH(PTR_W)
  ) u_wr_pointer_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_sync)
  );

  assign wr_binary_sync = gray_to_binary(wr_gray_sync);
  assign rd_empty = (rd_gray_q == wr_gray_sync);
  assign rd_valid_o = rd_run && !rd_empty;
  assign rd_data_o = storage_q[rd_binary_q[DEPTH_LOG2-1:0]];
  assign pop = rd_valid_o && rd_ready_i;
  assign rd_binary_next = rd_flush ? '0 : rd_binary_q + PTR_W'(pop);

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_binary_q <= '0;
      rd_gray_q   <= '0;
    end else begin
      rd_binary_q <= rd_binary_next;
      rd_gray_q   <= rd_binary_next ^ (rd_binary_next >> 1);
    end
  end

  function automatic logic [PTR_W-1:0] gray_to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int i = int'(PTR_W) - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  // Check each level while its side runs, and let a flush drop a held beat.
  // The pins gate the checks too, since the synchronized resets start from an
  // unknown value before the first clock edge.
  `ELW_ASSERT_F(write_level_in_range, wr_clk_i, wr_rst_ni && wr_rst_n && wr_run,
                (wr_binary_q - rd_binary_sync) <= PTR_W'(DEPTH))
  `ELW_ASSERT_F(read_level_in_range, rd_clk_i, rd_rst_ni && rd_rst_n && rd_run,
                (wr_binary_sync - rd_binary_q) <= PTR_W'(DEPTH))
  `ELW_ASSERT(read_held, rd_clk_i, rd_rst_ni && rd_rst_n,
              (rd_valid_o && !rd_ready_i) |=> (rd_flush || (rd_valid_o && $stable(rd_data_o))))

endmodule
