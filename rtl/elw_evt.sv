// Statistics, events and interrupts

module elw_evt
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS  = 1,
    parameter int unsigned EVENT_SOURCES = 9
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Events carry their own frame, and counters survive a timeline restart
    input frame_t rx_frame_i,
    input logic   timeline_restart_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Byte counters and deadline misses
    input  logic        [NUM_CHANNELS-1:0] granted_valid_i,
    output logic        [NUM_CHANNELS-1:0] granted_ready_o,
    input  byte_count_t                    granted_i      [NUM_CHANNELS],
    input  logic                           used_valid_i,
    output logic                           used_ready_o,
    input  byte_count_t                    used_i,
    input  logic                           miss_valid_i,
    output logic                           miss_ready_o,
    input  queue_t                         miss_queue_i,

    // Receiver results
    input logic      [NUM_CHANNELS-1:0] rx_event_valid_i,
    input rx_event_t                    rx_event_i      [NUM_CHANNELS],

    // Event bus
    input event_t event_i[EVENT_SOURCES],

    // Host tables and interrupt
    /* verilator lint_off UNUSEDSIGNAL */
    // The statistics and event tables exist once, so the channel bit is not decoded
    input  table_req_t table_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output table_rsp_t table_rsp_o,
    output logic       irq_o
);

  `include "elw_assert.svh"

  localparam int unsigned ALL_SOURCES = EVENT_SOURCES + NUM_CHANNELS;
  localparam int unsigned LEVEL_W = $clog2(EVENT_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_QUEUE,
    HOST_ONU,
    HOST_POP
  } host_state_e;

  // Sources of the event FIFO
  event_t all_events[ALL_SOURCES];
  event_t onu_events[NUM_CHANNELS];
  logic missing_alarm;

  // Event FIFO
  logic pop;
  logic pop_done;
  event_t pop_event;
  logic [LEVEL_W-1:0] level;
  logic [15:0] drops;
  logic drop;
  rframe_t popped_frame_q;
  logic [EVENT_DATA_W-1:0] popped_data_q;

  // Host access
  host_state_e host_state_q;
  logic request;
  logic queue_start;
  logic queue_done;
  logic [31:0] queue_data;
  logic onu_start;
  logic onu_done;
  logic [31:0] onu_data;
  logic [31:0] event_word;

  // Interrupts
  logic [NUM_IRQ-1:0] cause;
  logic [NUM_IRQ-1:0] cause_q;
  logic [NUM_IRQ-1:0] status_q;
  logic [NUM_IRQ-1:0] mask_q;
  logic [NUM_IRQ-1:0] clear;
  logic mask_write;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  elw_evt_queue_stats #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_queue_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .granted_valid_i(granted_valid_i),
      .granted_ready_o(granted_ready_o),
      .granted_i      (granted_i),
      .used_valid_i   (used_valid_i),
      .used_ready_o   (used_ready_o),
      .used_i         (used_i),
      .miss_valid_i   (miss_valid_i),
      .miss_ready_o   (miss_ready_o),
      .miss_queue_i   (miss_queue_i),
      .read_start_i   (queue_start),
      .read_queue_i   (table_req_i.index),
      .read_word_i    (table_req_i.word),
      .read_done_o    (queue_done),
      .read_data_o    (queue_data)
  );

  elw_evt_onu_stats #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_onu_stats (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rx_event_valid_i(rx_event_valid_i),
      .rx_event_i      (rx_event_i),
      .event_o         (onu_events),
      .missing_alarm_o (missing_alarm),
      .read_start_i    (onu_start),
      .read_index_i    (table_req_i.index),
      .read_done_o     (onu_done),
      .read_data_o     (onu_data)
  );

  // ---------------------------------------------------------------------------
  // Event FIFO
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < EVENT_SOURCES; s++) begin
      all_events[s] = event_i[s];
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      all_events[EVENT_SOURCES+c] = onu_events[c];
    end
  end

  elw_evt_fifo #(
      .SOURCES(ALL_SOURCES)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .event_i    (all_events),
      .pop_i      (pop),
      .pop_done_o (pop_done),
      .pop_event_o(pop_event),
      .level_o    (level),
      .drops_o    (drops),
      .drop_o     (drop)
  );

  // ---------------------------------------------------------------------------
  // Host access
  // ---------------------------------------------------------------------------

  assign request = table_req_i.valid && !table_rsp_o.ack && (host_state_q == HOST_IDLE) &&
      (table_req_i.table_id == TBL_QUEUE_STATS || table_req_i.table_id == TBL_ONU_STATS ||
       table_req_i.table_id == TBL_EVENT);
  assign queue_start = request && !table_req_i.write && table_req_i.table_id == TBL_QUEUE_STATS;
  assign onu_start = request && !table_req_i.write && table_req_i.table_id == TBL_ONU_STATS;
  assign pop = request && !table_req_i.write && table_req_i.table_id == TBL_EVENT &&
      table_req_i.index == '0 && table_req_i.word == 2'd0;

  // Registers of the event table that answer at once
  always_comb begin
    event_word = '0;
    if (table_req_i.index == 10'd0 && table_req_i.word == 2'd1) begin
      event_word = 32'(popped_frame_q);
    end else if (table_req_i.index == 10'd0 && table_req_i.word == 2'd2) begin
      event_word = {drops, 16'(level)};
    end else if (table_req_i.index == 10'd0 && table_req_i.word == 2'd3) begin
      event_word = 32'(popped_data_q);
    end else if (table_req_i.index == 10'd1 && table_req_i.word == 2'd0) begin
      event_word = 32'(status_q);
    end else if (table_req_i.index == 10'd1 && table_req_i.word == 2'd1) begin
      event_word = 32'(mask_q);
    end
  end

  assign clear = (request && table_req_i.write && table_req_i.table_id == TBL_EVENT &&
                  table_req_i.index == 10'd1 && table_req_i.word == 2'd0) ?
      table_req_i.wdata[NUM_IRQ-1:0] : '0;
  assign mask_write = request && table_req_i.write && table_req_i.table_id == TBL_EVENT &&
      table_req_i.index == 10'd1 && table_req_i.word == 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_state_q <= HOST_IDLE;
      table_rsp_o <= '0;
      popped_frame_q <= '0;
      popped_data_q <= '0;
    end else begin
      table_rsp_o <= '0;
      unique case (host_state_q)
        HOST_IDLE: begin
          if (queue_start) begin
            host_state_q <= HOST_QUEUE;
          end else if (onu_start) begin
            host_state_q <= HOST_ONU;
          end else if (pop) begin
            host_state_q <= HOST_POP;
          end else if (request) begin
            table_rsp_o <= table_rsp_t'{
                ack: 1'b1,
                refused: 1'b0,
                rdata: (table_req_i.table_id == TBL_EVENT && !table_req_i.write) ? event_word : '0
            };
          end
        end
        HOST_QUEUE: begin
          if (queue_done) begin
            table_rsp_o  <= table_rsp_t'{ack: 1'b1, refused: 1'b0, rdata: queue_data};
            host_state_q <= HOST_IDLE;
          end
        end
        HOST_ONU: begin
          if (onu_done) begin
            table_rsp_o  <= table_rsp_t'{ack: 1'b1, refused: 1'b0, rdata: onu_data};
            host_state_q <= HOST_IDLE;
          end
        end
        HOST_POP: begin
          if (pop_done) begin
            table_rsp_o <= table_rsp_t'{
                ack: 1'b1,
                refused: 1'b0,
                rdata: {pop_event.valid, 7'b0, pop_event.event_type, pop_event.id}
            };
            if (pop_event.valid) begin
              popped_frame_q <= pop_event.frame;
              popped_data_q  <= pop_event.data;
            end
            host_state_q <= HOST_IDLE;
          end
        end
        default: host_state_q <= HOST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  // Take causes from the bus, so an event dropped by a full FIFO still counts
  always_comb begin
    cause = '0;
    cause[IRQ_EVENT_FIFO] = (level != '0);
    cause[IRQ_EVENT_DROP] = drop;
    cause[IRQ_MISSING_BURST] = missing_alarm;
    cause[IRQ_DEADLINE_MISS] = miss_valid_i && miss_ready_o;
    for (int s = 0; s < EVENT_SOURCES; s++) begin
      if (event_i[s].valid) begin
        unique case (event_i[s].event_type)
          EVT_COMMIT_DONE, EVT_COMMIT_REFUSED: cause[IRQ_COMMIT] = 1'b1;
          EVT_MAP_FALLBACK: cause[IRQ_MAP_FALLBACK] = 1'b1;
          EVT_MAP_LOST: cause[IRQ_MAP_LOST] = 1'b1;
          EVT_DEADLINE_MISS: cause[IRQ_DEADLINE_MISS] = 1'b1;
          EVT_TIME_STEP, EVT_TIMELINE_RESTART: cause[IRQ_TIME] = 1'b1;
          default: begin
          end
        endcase
      end
    end
  end

  // A cause in the cycle of a write-one-to-clear keeps its bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
      status_q <= '0;
      mask_q <= '0;
      irq_o <= 1'b0;
    end else begin
      cause_q  <= cause;
      status_q <= (status_q & ~clear) | cause_q;
      if (mask_write) begin
        mask_q <= table_req_i.wdata[NUM_IRQ-1:0];
      end
      irq_o <= |(status_q & mask_q);
    end
  end

  `ELW_ASSERT(one_table_request, clk_i, rst_ni, $onehot0({queue_start, onu_start, pop}))
  `ELW_ASSERT(ack_one_cycle, clk_i, rst_ni, table_rsp_o.ack |=> !table_rsp_o.ack)

endmodule
