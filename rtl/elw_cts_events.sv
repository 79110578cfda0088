// Deadline misses and events

module elw_cts_events
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Bookings dropped by a sweep
    input logic sweep_miss_valid_i,
    output logic sweep_miss_ready_o,
    input queue_t sweep_miss_queue_i,
    input rframe_t sweep_miss_frame_i,

    // Bookings lost by a fallback or a lost map
    input  logic         [NUM_CHANNELS-1:0] booking_lost_valid_i,
    output logic         [NUM_CHANNELS-1:0] booking_lost_ready_o,
    input  booking_ref_t                    booking_lost_i      [NUM_CHANNELS],
    output entry_index_t                    lost_entry_o        [NUM_CHANNELS],
    input  logic         [NUM_CHANNELS-1:0] lost_valid_i,
    input  queue_t                          lost_queue_i        [NUM_CHANNELS],
    output logic         [NUM_CHANNELS-1:0] lost_counted_o,

    // Deadline misses to the counters
    output logic   miss_valid_o,
    input  logic   miss_ready_i,
    output queue_t miss_queue_o,

    output event_t event_o
);

  `include "elw_assert.svh"

  localparam int unsigned LOST_DEPTH = 4;
  localparam int unsigned MISS_DEPTH = 4;
  localparam int unsigned LOST_W = QUEUE_W + RFRAME_W;

  typedef struct packed {
    queue_t  queue;
    rframe_t frame;
  } incident_t;

  logic [NUM_CHANNELS-1:0] lost_push;
  logic [NUM_CHANNELS-1:0] lost_room;
  logic [NUM_CHANNELS-1:0] lost_ready;
  logic [NUM_CHANNELS-1:0] lost_pop;
  incident_t lost_head[NUM_CHANNELS];
  incident_t lost_in[NUM_CHANNELS];
  logic lost_any;
  incident_t lost_next;

  logic second_q;
  incident_t second_incident_q;
  logic second_take;
  logic lost_take;
  logic miss_push;
  logic miss_room;
  queue_t miss_push_queue;
  logic sweep_take;
  event_t event_d;

  // ---------------------------------------------------------------------------
  // Lost bookings, resolved to their queue and buffered per channel
  // ---------------------------------------------------------------------------

  // Hold a report at the map unit while the buffer of its channel is full. A report is
  // counted, and cleared from the sealed bookings, in the cycle it enters the buffer. A report
  // whose entry has no region is taken and dropped.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lost

    /* verilator lint_off UNUSEDSIGNAL */
    // Each buffer reports its level for the assertions only
    logic [$clog2(LOST_DEPTH+1)-1:0] level;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lost_entry_o[c] = booking_lost_i[c].entry;
    assign booking_lost_ready_o[c] = lost_room[c];
    assign lost_push[c] = booking_lost_valid_i[c] && lost_valid_i[c];
    assign lost_counted_o[c] = lost_push[c] && lost_room[c];
    assign lost_in[c] = '{queue: lost_queue_i[c], frame: booking_lost_i[c].frame[RFRAME_W-1:0]};

    elw_fifo_sync #(
        .WIDTH(LOST_W),
        .DEPTH(LOST_DEPTH)
    ) u_lost (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (1'b0),
        .wr_valid_i(lost_push[c]),
        .wr_ready_o(lost_room[c]),
        .wr_data_i (lost_in[c]),
        .rd_valid_o(lost_ready[c]),
        .rd_ready_i(lost_pop[c]),
        .rd_data_o (lost_head[c]),
        .level_o   (level)
    );

    `ELW_ASSERT_F(level_bound, clk_i, rst_ni, 32'(level) <= LOST_DEPTH)
  end

  // ---------------------------------------------------------------------------
  // Raise one event per cycle, for a lost booking its own event before its miss
  // ---------------------------------------------------------------------------

  // Raise a deadline miss only when its beat has room, so that no miss goes uncounted
  assign second_take = second_q && miss_room;
  assign lost_take = !second_q && lost_any;
  assign sweep_take = sweep_miss_valid_i && !second_q && !lost_any && miss_room;
  assign sweep_miss_ready_o = !second_q && !lost_any && miss_room;

  always_comb begin
    lost_any  = 1'b0;
    lost_next = lost_head[0];
    lost_pop  = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (lost_ready[c]) begin
        lost_any  = 1'b1;
        lost_next = lost_head[c];
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (lost_ready[c] && !second_q && (lost_pop == '0)) begin
        lost_pop[c] = 1'b1;
      end
    end
  end

  always_comb begin
    event_d = '0;
    miss_push = 1'b0;
    miss_push_queue = second_incident_q.queue;
    if (second_take) begin
      event_d = '{
          valid: 1'b1,
          event_type: EVT_DEADLINE_MISS,
          id: EVENT_ID_W'(second_incident_q.queue),
          frame: second_incident_q.frame,
          data: '0
      };
      miss_push = 1'b1;
    end else if (lost_take) begin
      event_d = '{
          valid: 1'b1,
          event_type: EVT_BOOKING_LOST,
          id: EVENT_ID_W'(lost_next.queue),
          frame: lost_next.frame,
          data: '0
      };
    end else if (sweep_take) begin
      event_d = '{
          valid: 1'b1,
          event_type: EVT_DEADLINE_MISS,
          id: EVENT_ID_W'(sweep_miss_queue_i),
          frame: sweep_miss_frame_i,
          data: '0
      };
      miss_push = 1'b1;
      miss_push_queue = sweep_miss_queue_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      second_incident_q <= '0;
      event_o <= '0;
    end else begin
      event_o <= event_d;
      if (second_take) begin
        second_q <= 1'b0;
      end else if (lost_take) begin
        second_q <= 1'b1;
        second_incident_q <= lost_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Miss beats to the counters
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // The level is reported for the assertion only
  logic [$clog2(MISS_DEPTH+1)-1:0] miss_level;
  /* verilator lint_on UNUSEDSIGNAL */

  elw_fifo_sync #(
      .WIDTH(QUEUE_W),
      .DEPTH(MISS_DEPTH)
  ) u_miss (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(miss_push),
      .wr_ready_o(miss_room),
      .wr_data_i (miss_push_queue),
      .rd_valid_o(miss_valid_o),
      .rd_ready_i(miss_ready_i),
      .rd_data_o (miss_queue_o),
      .level_o   (miss_level)
  );

  `ELW_ASSERT_STREAM(miss_held, clk_i, rst_ni, miss_valid_o, miss_ready_i, miss_queue_o)
  `ELW_ASSERT(miss_kept, clk_i, rst_ni, miss_push |-> miss_room)
  `ELW_ASSERT_F(miss_level_bound, clk_i, rst_ni, 32'(miss_level) <= MISS_DEPTH)
  `ELW_ASSERT(one_pop, clk_i, rst_ni, $onehot0(lost_pop))

endmodule
