// Allocator per-queue word accumulator

module elw_dba_accum
  import elw_pkg::*;
#(
    parameter int unsigned PORTS = 1,
    parameter int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P),
    localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned TOTAL_W = LEN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Input streams
    input  logic                enable_i,
    input  logic    [PORTS-1:0] valid_i,
    output logic    [PORTS-1:0] ready_o,
    input  refund_t             entry_i [PORTS],

    // Read, optionally clearing the entry read
    input  logic               read_i,
    input  logic               read_clear_i,
    input  logic [INDEX_W-1:0] read_queue_i,
    output logic [TOTAL_W-1:0] words_o,

    // Clear of one entry, and flush of the updates under way
    input logic               clear_i,
    input logic [INDEX_W-1:0] clear_queue_i,
    input logic               flush_i,

    output logic idle_o
);

  `include "elw_assert.svh"

  localparam logic [TOTAL_W-1:0] TOTAL_MAX = '1;

  logic [PORT_W-1:0] priority_q;
  logic [PORT_W-1:0] chosen;
  logic found;
  logic accept;
  refund_t accepted;

  // Read, sum and write stages, and the two writes that a later read can miss
  logic update_valid_q;
  logic [INDEX_W-1:0] update_queue_q;
  len_t update_words_q;
  logic sum_valid_q;
  logic [INDEX_W-1:0] sum_queue_q;
  len_t sum_words_q;
  logic [TOTAL_W-1:0] sum_read_q;
  logic [2:0] sum_match_q;
  logic written_valid_q;
  logic [INDEX_W-1:0] written_queue_q;
  logic [TOTAL_W-1:0] written_total_q;
  logic older_valid_q;
  logic [INDEX_W-1:0] older_queue_q;
  logic [TOTAL_W-1:0] older_total_q;
  logic [TOTAL_W-1:0] oldest_total_q;

  logic [TOTAL_W-1:0] stored;
  logic [TOTAL_W:0] sum;
  logic [TOTAL_W-1:0] total;

  logic ram_read;
  logic [INDEX_W-1:0] ram_read_queue;
  logic ram_write;
  logic [INDEX_W-1:0] ram_write_queue;
  logic [TOTAL_W-1:0] ram_write_data;
  logic [TOTAL_W-1:0] ram_read_data;

  // Pick the first valid port at or after the priority port
  always_comb begin
    logic [PORT_W-1:0] first_any;
    logic [PORT_W-1:0] first_high;
    logic found_high;
    first_any = '0;
    first_high = '0;
    found = 1'b0;
    found_high = 1'b0;
    for (int k = PORTS - 1; k >= 0; k--) begin
      if (valid_i[k]) begin
        first_any = PORT_W'(k);
        found = 1'b1;
        if (PORT_W'(k) >= priority_q) begin
          first_high = PORT_W'(k);
          found_high = 1'b1;
        end
      end
    end
    chosen = found_high ? first_high : first_any;
  end

  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      ready_o[k] = enable_i && found && (chosen == PORT_W'(k));
    end
  end

  assign accept   = enable_i && found;
  assign accepted = entry_i[chosen];

  // Rotate priority past the accepted port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (accept) begin
      priority_q <= (chosen == PORT_W'(PORTS - 1)) ? '0 : chosen + 1'b1;
    end
  end

  // Step the update through read, sum and write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q  <= 1'b0;
      sum_valid_q     <= 1'b0;
      written_valid_q <= 1'b0;
      older_valid_q   <= 1'b0;
    end else begin
      update_valid_q  <= accept && !flush_i;
      sum_valid_q     <= update_valid_q && !flush_i;
      written_valid_q <= sum_valid_q && !flush_i;
      older_valid_q   <= written_valid_q && !flush_i;
    end
  end

  // Match the read against the three updates ahead, which it can miss, while the RAM answers
  always_ff @(posedge clk_i) begin
    update_queue_q <= INDEX_W'(accepted.queue);
    update_words_q <= accepted.words;
    sum_queue_q <= update_queue_q;
    sum_words_q <= update_words_q;
    sum_read_q <= ram_read_data;
    sum_match_q[0] <= sum_valid_q && (sum_queue_q == update_queue_q);
    sum_match_q[1] <= written_valid_q && (written_queue_q == update_queue_q);
    sum_match_q[2] <= older_valid_q && (older_queue_q == update_queue_q);
    written_queue_q <= sum_queue_q;
    written_total_q <= total;
    older_queue_q <= written_queue_q;
    older_total_q <= written_total_q;
    oldest_total_q <= older_total_q;
  end

  // Take the newest total of the queue
  always_comb begin
    if (sum_match_q[0]) begin
      stored = written_total_q;
    end else if (sum_match_q[1]) begin
      stored = older_total_q;
    end else if (sum_match_q[2]) begin
      stored = oldest_total_q;
    end else begin
      stored = sum_read_q;
    end
  end

  assign sum = {1'b0, stored} + (TOTAL_W + 1)'(sum_words_q);
  assign total = sum[TOTAL_W] ? TOTAL_MAX : sum[TOTAL_W-1:0];

  // Share the RAM ports between update, read and clear
  assign ram_read = accept || read_i;
  assign ram_read_queue = read_i ? read_queue_i : INDEX_W'(accepted.queue);
  assign ram_write = written_valid_q || clear_i || (read_i && read_clear_i);
  assign ram_write_queue = written_valid_q ? written_queue_q : clear_i ? clear_queue_i :
      read_queue_i;
  assign ram_write_data = written_valid_q ? written_total_q : '0;

  elw_ram_1r1w #(
      .WIDTH(TOTAL_W),
      .DEPTH(NUM_QUEUES_P)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (ram_read),
      .raddr_i(ram_read_queue),
      .rdata_o(ram_read_data),
      .write_i(ram_write),
      .waddr_i(ram_write_queue),
      .wdata_i(ram_write_data)
  );

  assign words_o = ram_read_data;
  assign idle_o  = !accept && !update_valid_q && !sum_valid_q && !written_valid_q;

  // Port sharing
  `ELW_ASSERT(read_not_updating, clk_i, rst_ni, read_i |-> idle_o)
  `ELW_ASSERT(clear_not_updating, clk_i, rst_ni, clear_i |-> (idle_o && !(read_i && read_clear_i)))
  `ELW_ASSERT(ready_one_hot, clk_i, rst_ni, $onehot0(ready_o))
  `ELW_ASSERT_KNOWN(ready_known, clk_i, rst_ni, ready_o)

endmodule
