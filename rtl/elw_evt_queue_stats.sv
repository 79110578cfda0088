// Queue byte counters

module elw_evt_queue_stats
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Counter sources
    input  logic        [NUM_CHANNELS-1:0] granted_valid_i,
    output logic        [NUM_CHANNELS-1:0] granted_ready_o,
    input  byte_count_t                    granted_i      [NUM_CHANNELS],
    input  logic                           used_valid_i,
    output logic                           used_ready_o,
    input  byte_count_t                    used_i,
    input  logic                           miss_valid_i,
    output logic                           miss_ready_o,
    input  queue_t                         miss_queue_i,

    // Host reads, word 0 latches the entry
    input  logic          read_start_i,
    input  queue_t        read_queue_i,
    input  logic   [ 1:0] read_word_i,
    output logic          read_done_o,
    output logic   [31:0] read_data_o
);

  `include "elw_assert.svh"

  localparam int unsigned SOURCES = NUM_CHANNELS + 2;
  localparam int unsigned USED_SOURCE = NUM_CHANNELS;
  localparam int unsigned MISS_SOURCE = NUM_CHANNELS + 1;
  localparam int unsigned HALF_W = COUNTER_W / 2;

  typedef enum logic [1:0] {
    OP_GRANTED,
    OP_USED,
    OP_MISS,
    OP_READ
  } counter_op_e;

  typedef struct packed {
    logic [15:0] misses;
    logic [COUNTER_W-1:0] used;
    logic [COUNTER_W-1:0] granted;
  } queue_counters_t;

  // The upper halves of both byte counters, finished one stage later
  typedef struct packed {
    logic [HALF_W-1:0] used;
    logic [HALF_W-1:0] granted;
  } upper_t;

  // Clear sweep
  logic clearing_q;
  queue_t clear_queue_q;

  // Issue
  logic read_pending_q;
  queue_t read_queue_q;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic issue;
  counter_op_e issue_op;
  queue_t issue_queue;
  logic [COUNTER_W-1:0] issue_amount;

  // Request and fetch stages
  logic request_valid_q;
  counter_op_e request_op_q;
  queue_t request_queue_q;
  logic [COUNTER_W-1:0] request_amount_q;

  localparam int unsigned FORWARDS = 4;

  logic fetch_valid_q;
  counter_op_e fetch_op_q;
  queue_t fetch_queue_q;
  logic [COUNTER_W-1:0] fetch_amount_q;
  queue_counters_t fetch_entry;

  // Lower stage
  logic low_valid_q;
  counter_op_e low_op_q;
  queue_t low_queue_q;
  logic [COUNTER_W-1:0] low_amount_q;
  queue_counters_t low_read_q;
  logic [FORWARDS-1:0] low_match_q;
  queue_counters_t low_base;
  upper_t low_upper;
  logic [HALF_W:0] low_sum;
  logic [15:0] miss_sum;

  // Upper stage
  logic high_valid_q;
  counter_op_e high_op_q;
  queue_t high_queue_q;
  logic [HALF_W-1:0] high_amount_q;
  queue_counters_t high_entry_q;
  upper_t high_upper_q;
  logic high_carry_q;
  logic high_from_write_q;
  upper_t high_base;
  queue_counters_t high_result;

  // Write stage and the two writes a later read can miss
  logic write_valid_q;
  queue_t write_queue_q;
  queue_counters_t write_entry_q;
  logic last_valid_q;
  queue_t last_queue_q[2];
  queue_counters_t last_entry_q[2];
  logic write;
  queue_t write_queue;
  queue_counters_t write_entry;

  // Host latch
  queue_counters_t latch_q;
  logic word_pending_q;
  logic [1:0] word_q;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // A host read takes the slot, because it is rare and the host waits for it
  assign request = {miss_valid_i, used_valid_i, granted_valid_i};
  assign issue   = !clearing_q && (read_pending_q || request != '0);

  elw_evt_arbiter #(
      .WIDTH(SOURCES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request & {SOURCES{!clearing_q && !read_pending_q}}),
      .advance_i(1'b1),
      .grant_o  (grant)
  );

  assign granted_ready_o = grant[NUM_CHANNELS-1:0];
  assign used_ready_o = grant[USED_SOURCE];
  assign miss_ready_o = grant[MISS_SOURCE];

  always_comb begin
    issue_op = OP_READ;
    issue_queue = read_queue_q;
    issue_amount = '0;
    if (!read_pending_q) begin
      if (grant[MISS_SOURCE]) begin
        issue_op = OP_MISS;
        issue_queue = miss_queue_i;
      end
      if (grant[USED_SOURCE]) begin
        issue_op = OP_USED;
        issue_queue = used_i.queue;
        issue_amount = used_i.bytes;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (grant[c]) begin
          issue_op = OP_GRANTED;
          issue_queue = granted_i[c].queue;
          issue_amount = granted_i[c].bytes;
        end
      end
    end
  end

  // Register the request, because the arbiter decides it late
  always_ff @(posedge clk_i) begin
    request_op_q <= issue_op;
    request_queue_q <= issue_queue;
    request_amount_q <= issue_amount;
  end

  // Hand the RAM the issue itself. It registers the read in the same cycle as
  // the request stage, with its own address copy for each macro row.
  elw_ram_1r1w #(
      .WIDTH     ($bits(queue_counters_t)),
      .DEPTH     (NUM_QUEUES),
      .READ_AHEAD(1'b1)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (issue),
      .raddr_i(issue_queue),
      .rdata_o(fetch_entry),
      .write_i(write),
      .waddr_i(write_queue),
      .wdata_i(write_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      fetch_valid_q <= 1'b0;
      low_valid_q <= 1'b0;
      high_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      request_valid_q <= issue;
      fetch_valid_q <= request_valid_q;
      low_valid_q <= fetch_valid_q;
      high_valid_q <= low_valid_q;
      write_valid_q <= high_valid_q;
      last_valid_q <= write_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch and match
  // ---------------------------------------------------------------------------

  // Register the entry and match it against the four operations ahead, whose writes it missed
  always_ff @(posedge clk_i) begin
    fetch_op_q <= request_op_q;
    fetch_queue_q <= request_queue_q;
    fetch_amount_q <= request_amount_q;

    low_op_q <= fetch_op_q;
    low_queue_q <= fetch_queue_q;
    low_amount_q <= fetch_amount_q;
    low_read_q <= fetch_entry;
    low_match_q[0] <= low_valid_q && (low_queue_q == fetch_queue_q);
    low_match_q[1] <= high_valid_q && (high_queue_q == fetch_queue_q);
    low_match_q[2] <= write_valid_q && (write_queue_q == fetch_queue_q);
    low_match_q[3] <= last_valid_q && (last_queue_q[0] == fetch_queue_q);
  end

  // ---------------------------------------------------------------------------
  // Lower halves and the miss count
  // ---------------------------------------------------------------------------

  // The operation just ahead has finished only its lower halves, so its upper
  // halves are taken in the next stage
  always_comb begin
    if (low_match_q[0]) begin
      low_base = high_entry_q;
    end else if (low_match_q[1]) begin
      low_base = write_entry_q;
    end else if (low_match_q[2]) begin
      low_base = last_entry_q[0];
    end else if (low_match_q[3]) begin
      low_base = last_entry_q[1];
    end else begin
      low_base = low_read_q;
    end
    low_upper = upper_t'{
        used: low_base.used[COUNTER_W-1:HALF_W],
        granted: low_base.granted[COUNTER_W-1:HALF_W]
    };
  end

  always_comb begin
    low_sum = '0;
    if (low_op_q == OP_GRANTED) begin
      low_sum = {1'b0, low_base.granted[HALF_W-1:0]} + {1'b0, low_amount_q[HALF_W-1:0]};
    end else if (low_op_q == OP_USED) begin
      low_sum = {1'b0, low_base.used[HALF_W-1:0]} + {1'b0, low_amount_q[HALF_W-1:0]};
    end
    miss_sum = (low_base.misses == '1) ? low_base.misses : low_base.misses + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    high_op_q <= low_op_q;
    high_queue_q <= low_queue_q;
    high_amount_q <= low_amount_q[COUNTER_W-1:HALF_W];
    high_from_write_q <= low_match_q[0];
    high_upper_q <= low_upper;
    high_carry_q <= low_sum[HALF_W];
    high_entry_q <= low_base;
    if (low_op_q == OP_GRANTED) begin
      high_entry_q.granted[HALF_W-1:0] <= low_sum[HALF_W-1:0];
    end
    if (low_op_q == OP_USED) begin
      high_entry_q.used[HALF_W-1:0] <= low_sum[HALF_W-1:0];
    end
    if (low_op_q == OP_MISS) begin
      high_entry_q.misses <= miss_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Upper halves and write
  // ---------------------------------------------------------------------------

  // The previous operation's upper halves land in the write register now
  assign high_base = high_from_write_q ? upper_t
'{
          used: write_entry_q.used[COUNTER_W-1:HALF_W],
          granted: write_entry_q.granted[COUNTER_W-1:HALF_W]
      }
      : high_upper_q;

  always_comb begin
    high_result = high_entry_q;
    high_result.granted[COUNTER_W-1:HALF_W] = high_base.granted;
    high_result.used[COUNTER_W-1:HALF_W] = high_base.used;
    if (high_op_q == OP_GRANTED) begin
      high_result.granted[COUNTER_W-1:HALF_W] = high_base.granted + high_amount_q +
          HALF_W'(high_carry_q);
    end
    if (high_op_q == OP_USED) begin
      high_result.used[COUNTER_W-1:HALF_W] = high_base.used + high_amount_q + HALF_W'(high_carry_q);
    end
  end

  // Write from a register, because the RAM inputs sit behind the tile decode
  always_ff @(posedge clk_i) begin
    write_queue_q   <= high_queue_q;
    write_entry_q   <= high_result;
    last_queue_q[0] <= write_queue_q;
    last_entry_q[0] <= write_entry_q;
    last_queue_q[1] <= last_queue_q[0];
    last_entry_q[1] <= last_entry_q[0];
  end

  assign write = clearing_q || write_valid_q;
  assign write_queue = clearing_q ? clear_queue_q : write_queue_q;
  assign write_entry = clearing_q ? '0 : write_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q <= 1'b1;
      clear_queue_q <= '0;
    end else begin
      if (clearing_q) begin
        clear_queue_q <= clear_queue_q + 1'b1;
        if (clear_queue_q == queue_t'(NUM_QUEUES - 1)) begin
          clearing_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host reads
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      word_pending_q <= 1'b0;
      read_done_o <= 1'b0;
    end else begin
      read_done_o <= 1'b0;
      word_pending_q <= 1'b0;
      if (read_start_i && read_word_i == 2'd0) begin
        read_pending_q <= 1'b1;
      end else if (read_start_i) begin
        word_pending_q <= 1'b1;
      end
      if (issue && read_pending_q) begin
        read_pending_q <= 1'b0;
      end
      if (high_valid_q && high_op_q == OP_READ) begin
        read_done_o <= 1'b1;
      end
      if (word_pending_q) begin
        read_done_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start_i) begin
      read_queue_q <= read_queue_i;
      word_q <= read_word_i;
    end
    if (high_valid_q && high_op_q == OP_READ) begin
      latch_q <= high_result;
      read_data_o <= high_result.granted[31:0];
    end else if (word_pending_q) begin
      unique case (word_q)
        2'd1: read_data_o <= 32'(latch_q.granted[COUNTER_W-1:32]);
        2'd2: read_data_o <= latch_q.used[31:0];
        default: read_data_o <= {latch_q.misses, latch_q.used[COUNTER_W-1:32]};
      endcase
    end
  end

  `ELW_ASSERT(read_when_idle, clk_i, rst_ni, read_start_i |-> !read_pending_q)
  `ELW_ASSERT_STREAM(miss_stream, clk_i, rst_ni, miss_valid_i, miss_ready_o, miss_queue_i)
  `ELW_ASSERT_STREAM(used_stream, clk_i, rst_ni, used_valid_i, used_ready_o, used_i)

endmodule
