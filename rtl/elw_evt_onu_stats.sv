// Missing burst and delimiter counters

module elw_evt_onu_stats
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Receiver results, one per channel and cycle
    input logic      [NUM_CHANNELS-1:0] rx_event_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the kind, ONU, frame and deactivated flag are counted
    input rx_event_t                    rx_event_i      [NUM_CHANNELS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Events and the missing-burst cause
    output event_t event_o        [NUM_CHANNELS],
    output logic   missing_alarm_o,

    // Host reads
    input  logic        read_start_i,
    input  logic [ 9:0] read_index_i,
    output logic        read_done_o,
    output logic [31:0] read_data_o
);

  `include "elw_assert.svh"

  localparam int unsigned BUFFER_DEPTH = 8;
  localparam int unsigned SOURCES = NUM_CHANNELS + 1;
  localparam int unsigned HOST_SOURCE = NUM_CHANNELS;

  // Missing bursts of one ONU, while active and while deactivated
  typedef struct packed {
    logic [15:0] deactivated;
    logic [15:0] active;
  } onu_counters_t;

  typedef struct packed {
    onu_t onu;
    logic deactivated;
  } miss_t;

  // Clear sweep
  logic clearing_q;
  onu_t clear_onu_q;

  // Per-channel buffers and counters
  logic [NUM_CHANNELS-1:0] missing;
  logic [NUM_CHANNELS-1:0] unexpected;
  logic [NUM_CHANNELS-1:0] buffer_ready;
  logic [NUM_CHANNELS-1:0] buffer_valid;
  logic [NUM_CHANNELS-1:0] buffer_pop;
  miss_t buffer_head[NUM_CHANNELS];
  logic [31:0] unexpected_q[NUM_CHANNELS];

  // Read-modify-write
  logic read_pending_q;
  onu_t read_onu_q;
  logic [SOURCES-1:0] grant;
  logic issue;
  logic issue_read;
  miss_t issue_miss;
  logic stage_valid_q;
  logic stage_read_q;
  miss_t stage_miss_q;
  onu_counters_t read_entry;
  onu_counters_t base;
  onu_counters_t result;
  logic last_valid_q;
  onu_t last_onu_q;
  onu_counters_t last_entry_q;
  logic write;

  // ---------------------------------------------------------------------------
  // Receiver results
  // ---------------------------------------------------------------------------

  // Results seen during the clear after reset belong to the old state and are dropped
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [$clog2(BUFFER_DEPTH+1)-1:0] level;

    assign missing[c] = rx_event_valid_i[c] && !clearing_q && rx_event_i[c].kind == RX_MISSING;
    assign unexpected[c] = rx_event_valid_i[c] && !clearing_q &&
        rx_event_i[c].kind == RX_UNEXPECTED;

    elw_fifo_sync #(
        .WIDTH($bits(miss_t)),
        .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (1'b0),
        .wr_valid_i(missing[c]),
        .wr_ready_o(buffer_ready[c]),
        .wr_data_i (miss_t'{onu: rx_event_i[c].onu, deactivated: rx_event_i[c].deactivated}),
        .rd_valid_o(buffer_valid[c]),
        .rd_ready_i(buffer_pop[c]),
        .rd_data_o (buffer_head[c]),
        .level_o   (level)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unexpected_q[c] <= '0;
        event_o[c] <= '0;
      end else begin
        if (unexpected[c] && unexpected_q[c] != '1) begin
          unexpected_q[c] <= unexpected_q[c] + 1'b1;
        end
        event_o[c] <= '0;
        if (missing[c] && !rx_event_i[c].deactivated) begin
          event_o[c] <= event_t'{
              valid: 1'b1,
              event_type: EVT_MISSING_BURST,
              id: EVENT_ID_W'(rx_event_i[c].onu),
              frame: rx_event_i[c].frame,
              data: '0
          };
        end else if (unexpected[c]) begin
          event_o[c] <= event_t'{
              valid: 1'b1,
              event_type: EVT_UNEXPECTED_DELIM,
              id: EVENT_ID_W'(c),
              frame: rx_event_i[c].frame,
              data: '0
          };
        end
      end
    end

    `ELW_ASSERT(buffer_kept, clk_i, rst_ni, missing[c] |-> buffer_ready[c])
    `ELW_ASSERT_F(level_bound, clk_i, rst_ni, 32'(level) <= BUFFER_DEPTH)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missing_alarm_o <= 1'b0;
    end else begin
      missing_alarm_o <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (missing[c] && !rx_event_i[c].deactivated) begin
          missing_alarm_o <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter update
  // ---------------------------------------------------------------------------

  elw_evt_arbiter #(
      .WIDTH(SOURCES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i({read_pending_q, buffer_valid} & {SOURCES{!clearing_q}}),
      .advance_i(1'b1),
      .grant_o  (grant)
  );

  assign buffer_pop = grant[NUM_CHANNELS-1:0];
  assign issue = (grant != '0);
  assign issue_read = grant[HOST_SOURCE];

  always_comb begin
    issue_miss = miss_t'{onu: read_onu_q, deactivated: 1'b0};
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (grant[c]) begin
        issue_miss = buffer_head[c];
      end
    end
  end

  elw_ram_1r1w #(
      .WIDTH($bits(onu_counters_t)),
      .DEPTH(NUM_ONUS)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (issue),
      .raddr_i(issue_miss.onu),
      .rdata_o(read_entry),
      .write_i(write),
      .waddr_i(clearing_q ? clear_onu_q : stage_miss_q.onu),
      .wdata_i(clearing_q ? '0 : result)
  );

  // Forward the previous write, which the read in the same cycle missed
  assign base = (last_valid_q && last_onu_q == stage_miss_q.onu) ? last_entry_q : read_entry;

  always_comb begin
    result = base;
    if (!stage_read_q && stage_miss_q.deactivated && base.deactivated != '1) begin
      result.deactivated = base.deactivated + 1'b1;
    end
    if (!stage_read_q && !stage_miss_q.deactivated && base.active != '1) begin
      result.active = base.active + 1'b1;
    end
  end

  assign write = clearing_q || (stage_valid_q && !stage_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q <= 1'b1;
      clear_onu_q <= '0;
      stage_valid_q <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      if (clearing_q) begin
        clear_onu_q <= clear_onu_q + 1'b1;
        if (clear_onu_q == onu_t'(NUM_ONUS - 1)) begin
          clearing_q <= 1'b0;
        end
      end
      stage_valid_q <= issue;
      last_valid_q  <= stage_valid_q && !stage_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_read_q <= issue_read;
    stage_miss_q <= issue_miss;
    last_onu_q   <= stage_miss_q.onu;
    last_entry_q <= result;
  end

  // ---------------------------------------------------------------------------
  // Host reads
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_done_o <= 1'b0;
    end else begin
      read_done_o <= 1'b0;
      if (read_start_i) begin
        if (read_index_i < 10'(NUM_ONUS)) begin
          read_pending_q <= 1'b1;
        end else begin
          read_done_o <= 1'b1;
        end
      end
      if (issue_read) begin
        read_pending_q <= 1'b0;
      end
      if (stage_valid_q && stage_read_q) begin
        read_done_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start_i) begin
      read_onu_q <= read_index_i[ONU_W-1:0];
      if (read_index_i >= 10'(NUM_ONUS)) begin
        read_data_o <= '0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (read_index_i == 10'(NUM_ONUS + c)) begin
            read_data_o <= unexpected_q[c];
          end
        end
      end
    end
    if (stage_valid_q && stage_read_q) begin
      read_data_o <= base;
    end
  end

  `ELW_ASSERT(read_when_idle, clk_i, rst_ni, read_start_i |-> !read_pending_q)

endmodule
