// Report ingest

module elw_rpt
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and receiver frame
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the age limit is used, and the receiver frame is read without the tick
    input config_t                  config_i,
    input frame_t                   rx_frame_i,
    input logic                     frame_tick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     timeline_restart_i,
    input logic    [NUM_QUEUES-1:0] queue_active_i,

    // Upstream framer records
    input  logic [NUM_CHANNELS-1:0]       s_report_tvalid_i,
    output logic [NUM_CHANNELS-1:0]       s_report_tready_o,
    input  logic [NUM_CHANNELS-1:0][63:0] s_report_tdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every beat is one record, so tlast carries nothing
    input  logic [NUM_CHANNELS-1:0]       s_report_tlast_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocator port
    input  logic                         lock_i,
    input  logic                         demand_request_i,
    input  queue_t                       demand_queue_i,
    output logic          [DEMAND_W-1:0] demand_words_o,
    input  logic                         inflight_add_valid_i,
    input  inflight_add_t                inflight_add_i,

    // Used bytes to the event unit
    output logic        used_valid_o,
    input  logic        used_ready_i,
    output byte_count_t used_o,

    // Host tables and events
    /* verilator lint_off UNUSEDSIGNAL */
    // The channel field does not select anything in these tables
    input  table_req_t table_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output table_rsp_t table_rsp_o,
    output event_t     event_o
);

  `include "elw_assert.svh"

  localparam int unsigned CHANNEL_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned LOCK_WAIT = 8;
  localparam int unsigned LOCK_AGE_W = $clog2(LOCK_WAIT + 1);
  localparam int unsigned USED_DEPTH = 6;
  localparam int unsigned USED_LEVEL_W = $clog2(USED_DEPTH + 1);
  localparam int unsigned NUM_COUNTERS = 6;
  localparam int unsigned COUNTER_INDEX_W = 3;
  localparam int unsigned REPORT_COUNTER_W = 32;

  // Report counter indices, the first three double as drop reasons
  localparam logic [COUNTER_INDEX_W-1:0] COUNT_MALFORMED = 3'd0;
  localparam logic [COUNTER_INDEX_W-1:0] COUNT_UNKNOWN = 3'd1;
  localparam logic [COUNTER_INDEX_W-1:0] COUNT_STALE = 3'd2;
  localparam logic [COUNTER_INDEX_W-1:0] COUNT_LOST = 3'd3;
  localparam logic [COUNTER_INDEX_W-1:0] COUNT_REPORTS = 3'd4;
  localparam logic [COUNTER_INDEX_W-1:0] COUNT_ARRIVALS = 3'd5;

  localparam logic [DEMAND_W-1:0] DEMAND_MAX = '1;

  typedef struct packed {
    logic report_valid;
    logic [DEMAND_W-1:0] backlog;
    rframe_t report_frame;
    logic [DEMAND_W-1:0] inflight;
    logic grant_valid;
    rframe_t grant_frame;
  } queue_state_t;

  localparam int unsigned STATE_W = $bits(queue_state_t);

  typedef enum logic [2:0] {
    OP_RECORD,
    OP_DEMAND,
    OP_ADD,
    OP_TABLE,
    OP_CLEAR
  } state_op_e;

  // One state operation as it travels down the pipeline
  typedef struct packed {
    state_op_e op;
    logic demand;
    logic demand_zero;
    queue_t queue;
    logic [63:0] record;
    logic add_granted;
    logic signed [LEN_W+1:0] add_words;
    rframe_t add_frame;
    logic [1:0] word;
    logic keep;
  } operation_t;

  // Serial frame order, true when frame a lies before frame b
  function automatic logic frame_before(rframe_t a, rframe_t b);
    rframe_t difference;
    difference = a - b;
    return difference[RFRAME_W-1];
  endfunction

  // Serial frame order, true when frame a is frame b or lies before it. A distance of exactly
  // 2^15 counts a as older, so this is not the inverse of frame_before(b, a).
  function automatic logic frame_reached(rframe_t a, rframe_t b);
    rframe_t difference;
    difference = a - b;
    return difference[RFRAME_W-1] || (difference == '0);
  endfunction

  // Add to a report counter, holding at the maximum
  function automatic logic [REPORT_COUNTER_W-1:0] saturating_add(logic [REPORT_COUNTER_W-1:0] count,
                                                                 logic [DEMAND_W-1:0] amount);
    logic [REPORT_COUNTER_W:0] sum;
    sum = {1'b0, count} + (REPORT_COUNTER_W + 1)'(amount);
    return sum[REPORT_COUNTER_W] ? '1 : sum[REPORT_COUNTER_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Frame thresholds
  // ---------------------------------------------------------------------------

  // Each serial window test needs two subtracts against the stored frame. The
  // thresholds are registered, so the receiver frame is seen one cycle late.
  rframe_t rx_q;
  rframe_t age_threshold_q;
  rframe_t past_threshold_q;
  logic    age_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_q <= '0;
      age_threshold_q <= '0;
      past_threshold_q <= '0;
      age_enable_q <= 1'b0;
    end else begin
      rx_q <= rframe_t'(rx_frame_i);
      age_threshold_q <= rframe_t'(rx_frame_i) - rframe_t'(config_i.age_limit);
      past_threshold_q <= rframe_t'(rx_frame_i) - rframe_t'(2);
      age_enable_q <= (config_i.age_limit != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Clear sweep and lock
  // ---------------------------------------------------------------------------

  logic                    clear_q;
  logic                    clear_keep_q;
  queue_t                  clear_addr_q;
  logic   [LOCK_AGE_W-1:0] lock_age_q;
  logic                    lock_owned;

  // Sweep every entry after reset, and the frame-stamped fields after a restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
      clear_keep_q <= 1'b0;
      clear_addr_q <= '0;
    end else if (timeline_restart_i) begin
      clear_q <= 1'b1;
      clear_keep_q <= clear_q ? clear_keep_q : 1'b1;
      clear_addr_q <= '0;
    end else if (clear_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == queue_t'(NUM_QUEUES - 1)) begin
        clear_q <= 1'b0;
      end
    end
  end

  // Count the cycles since the lock rose
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_age_q <= '0;
    end else if (!lock_i) begin
      lock_age_q <= '0;
    end else if (lock_age_q != LOCK_AGE_W'(LOCK_WAIT)) begin
      lock_age_q <= lock_age_q + 1'b1;
    end
  end

  assign lock_owned = (lock_age_q == LOCK_AGE_W'(LOCK_WAIT));

  // ---------------------------------------------------------------------------
  // Host table requests
  // ---------------------------------------------------------------------------

  logic table_mine;
  logic table_new;
  logic table_simple;
  logic table_busy_q;
  logic table_wait_q;
  logic table_issue;
  logic lock_op;
  logic ack_q;
  logic [31:0] rdata_q;
  logic [REPORT_COUNTER_W-1:0] counter_q[NUM_COUNTERS];
  logic [REPORT_COUNTER_W-1:0] counter_read;

  assign table_mine = table_req_i.valid &&
      ((table_req_i.table_id == TBL_QUEUE_STATE) || (table_req_i.table_id == TBL_COUNTERS));
  assign table_new = table_mine && !table_busy_q;
  assign table_simple = table_req_i.write || (table_req_i.table_id == TBL_COUNTERS);

  // Take the state read port in a cycle the allocator leaves free
  assign lock_op = demand_request_i || inflight_add_valid_i;
  assign table_issue = table_wait_q && !clear_q && !lock_op;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_busy_q <= 1'b0;
      table_wait_q <= 1'b0;
    end else begin
      if (table_new) begin
        table_busy_q <= 1'b1;
      end else if (ack_q) begin
        table_busy_q <= 1'b0;
      end

      if (table_new && !table_simple) begin
        table_wait_q <= 1'b1;
      end else if (table_issue) begin
        table_wait_q <= 1'b0;
      end
    end
  end

  // Read one report counter
  always_comb begin
    counter_read = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (table_req_i.index == 10'(k)) begin
        counter_read = counter_q[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue stage, one state operation per cycle
  // ---------------------------------------------------------------------------

  logic        [   CHANNEL_W-1:0] last_channel_q;
  logic        [   CHANNEL_W-1:0] pick_channel;
  logic                           pick_found;
  logic                           used_room;
  logic                           ingest_take;
  logic        [            63:0] pick_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the queue is needed before the state read
  report_rec_t                    pick_record;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           issue_valid;
  state_op_e                      issue_op;
  queue_t                         issue_queue;

  operation_t                     issue_operation;
  logic                           p0_valid_q;
  operation_t                     p0_q;
  logic                           p1_valid_q;
  operation_t                     p1_q;
  logic                           p2_valid_q;
  operation_t                     p2_q;
  logic                           p0_record;
  logic                           p1_record;
  logic                           p2_record_op;

  logic        [USED_LEVEL_W-1:0] used_level;

  // Pick the next waiting channel
  always_comb begin
    int unsigned candidate;
    pick_found   = 1'b0;
    pick_channel = '0;
    for (int unsigned step = 1; step <= NUM_CHANNELS; step++) begin
      candidate = int'(last_channel_q) + step;
      if (candidate >= NUM_CHANNELS) begin
        candidate = candidate - NUM_CHANNELS;
      end
      if (!pick_found && s_report_tvalid_i[candidate]) begin
        pick_found   = 1'b1;
        pick_channel = CHANNEL_W'(candidate);
      end
    end
  end

  assign pick_data = s_report_tdata_i[pick_channel];
  assign pick_record = report_rec_t'(pick_data);

  // Reserve a used slot for every record still in the pipeline
  assign p0_record = p0_valid_q && (p0_q.op == OP_RECORD);
  assign p1_record = p1_valid_q && (p1_q.op == OP_RECORD);
  assign used_room   = (32'(used_level) + 32'(p0_record) + 32'(p1_record) + 32'(p2_record_op)) <
      USED_DEPTH;

  assign ingest_take = pick_found && used_room && !clear_q && !lock_i && !lock_op && !table_wait_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      s_report_tready_o[c] = ingest_take && (pick_channel == CHANNEL_W'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_channel_q <= '0;
    end else if (ingest_take) begin
      last_channel_q <= pick_channel;
    end
  end

  // Choose the operation, the clear sweep first and ingest last. In-flight adds
  // that meet the clear are dropped, because a restart also drops their maps.
  always_comb begin
    issue_valid = 1'b1;
    issue_op = OP_CLEAR;
    issue_queue = clear_addr_q;
    if (clear_q) begin
      issue_op = OP_CLEAR;
      issue_queue = clear_addr_q;
    end else if (demand_request_i) begin
      issue_op = OP_DEMAND;
      issue_queue = demand_queue_i;
    end else if (inflight_add_valid_i) begin
      issue_op = OP_ADD;
      issue_queue = inflight_add_i.queue;
    end else if (table_wait_q) begin
      issue_op = OP_TABLE;
      issue_queue = table_req_i.index;
    end else if (ingest_take) begin
      issue_op = OP_RECORD;
      issue_queue = pick_record.queue;
    end else begin
      issue_valid = 1'b0;
    end
  end

  // Register the operation before it addresses the state RAM, whose address and read enable
  // fan out to every tile, and carry it while the state word is read
  always_comb begin
    issue_operation = '0;
    issue_operation.op = issue_op;
    issue_operation.demand = demand_request_i;
    // A demand read during the clear sees no stored report and returns zero
    issue_operation.demand_zero = clear_q && demand_request_i;
    issue_operation.queue = issue_queue;
    issue_operation.record = pick_data;
    issue_operation.add_granted = inflight_add_i.granted;
    issue_operation.add_words = inflight_add_i.words;
    issue_operation.add_frame = inflight_add_i.frame;
    issue_operation.word = table_req_i.word;
    issue_operation.keep = clear_keep_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p0_q <= '0;
      p1_valid_q <= 1'b0;
      p1_q <= '0;
      p2_valid_q <= 1'b0;
      p2_q <= '0;
    end else begin
      p0_valid_q <= issue_valid;
      p0_q <= issue_operation;
      p1_valid_q <= p0_valid_q;
      p1_q <= p0_q;
      p2_valid_q <= p1_valid_q;
      p2_q <= p1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue state RAM
  // ---------------------------------------------------------------------------

  localparam int unsigned FORWARDS = 3;

  logic         [ STATE_W-1:0] ram_rdata;
  logic                        write_valid_q;
  logic         [FORWARDS-1:0] written_valid_q;
  queue_t                      written_queue_q [FORWARDS];
  queue_state_t                written_state_q [FORWARDS];

  // Hand the RAM the issue itself, which it registers beside p0
  elw_ram_1r1w #(
      .WIDTH     (STATE_W),
      .DEPTH     (NUM_QUEUES),
      .READ_AHEAD(1'b1)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (issue_valid),
      .raddr_i(issue_operation.queue),
      .rdata_o(ram_rdata),
      .write_i(write_valid_q),
      .waddr_i(written_queue_q[0]),
      .wdata_i(written_state_q[0])
  );

  // ---------------------------------------------------------------------------
  // Record checks while the state word is read
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // The two views of one record each read their own fields
  report_rec_t                 p1_report;
  arrival_rec_t                p1_arrival;
  report_rec_t                 report;
  arrival_rec_t                arrival;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [DEMAND_W-1:0] p1_backlog_words;

  queue_state_t                p2_read_q;
  logic         [FORWARDS-1:0] p2_match_q;
  logic                        p2_is_report_q;
  logic                        p2_malformed_q;
  logic                        p2_unknown_q;
  logic         [DEMAND_W-1:0] p2_backlog_words_q;


  assign p1_report  = report_rec_t'(p1_q.record);
  assign p1_arrival = arrival_rec_t'(p1_q.record);

  // Round the backlog up to words
  always_comb begin
    logic [DEMAND_W:0] rounded;
    logic round_up;
    round_up = (p1_report.backlog_bytes[2:0] != '0);
    rounded  = {1'b0, p1_report.backlog_bytes[DEMAND_W+2:3]} + (DEMAND_W + 1)'(round_up);
    if (p1_report.backlog_bytes[BACKLOG_W-1:DEMAND_W+3] != '0 || rounded[DEMAND_W]) begin
      p1_backlog_words = DEMAND_MAX;
    end else begin
      p1_backlog_words = rounded[DEMAND_W-1:0];
    end
  end

  // Register the state word and match it against the three operations ahead, whose writes it missed
  always_ff @(posedge clk_i) begin
    p2_read_q <= queue_state_t'(ram_rdata);
    p2_match_q[0] <= p2_valid_q && (p2_q.queue == p1_q.queue);
    for (int k = 1; k < FORWARDS; k++) begin
      p2_match_q[k] <= written_valid_q[k-1] && (written_queue_q[k-1] == p1_q.queue);
    end
    p2_is_report_q <= (p1_report.kind == UP_REPORT);
    p2_malformed_q <= (p1_report.kind == UP_REPORT) ? (p1_report.reserved != '0) :
        (p1_arrival.status == ARRIVAL_INVALID);
    p2_unknown_q <= !queue_active_i[p1_q.queue];
    p2_backlog_words_q <= p1_backlog_words;
  end

  assign p2_record_op = p2_valid_q && (p2_q.op == OP_RECORD);

  // ---------------------------------------------------------------------------
  // Update stage
  // ---------------------------------------------------------------------------

  queue_state_t                       state;
  logic                               write_valid;
  queue_state_t                       write_state;
  logic                               is_report;
  logic                               malformed;
  logic                               unknown;
  logic                               stale;
  logic                               dropped;
  logic                               report_clears;
  logic         [       DEMAND_W-1:0] arrival_inflight;
  logic signed  [       DEMAND_W+1:0] add_sum;
  logic         [       DEMAND_W-1:0] add_inflight;
  logic                               report_reached;
  logic                               report_expired;
  logic                               grant_reached;
  logic                               grant_expired;
  logic                               aged;
  logic                               grant_past;
  logic                               lost;
  logic         [         DEMAND_W:0] backlog_net;
  logic         [       DEMAND_W-1:0] demand;
  logic                               used_push;
  logic                               used_push_ready;

  logic                               count_valid;
  logic         [COUNTER_INDEX_W-1:0] count_index;
  logic         [       DEMAND_W-1:0] count_amount;
  logic                               event_valid;
  event_type_e                        event_type;
  logic         [     EVENT_ID_W-1:0] event_id;
  logic         [               31:0] table_word;

  // Take the newest state of the queue
  always_comb begin
    state = p2_read_q;
    for (int k = FORWARDS - 1; k >= 0; k--) begin
      if (p2_match_q[k]) begin
        state = written_state_q[k];
      end
    end
  end

  // Validate the record
  assign report = report_rec_t'(p2_q.record);
  assign arrival = arrival_rec_t'(p2_q.record);
  assign is_report = p2_is_report_q;
  assign malformed = p2_malformed_q;
  assign unknown = p2_unknown_q;
  assign stale = is_report && state.report_valid && frame_before(report.frame, state.report_frame);
  assign dropped = malformed || unknown || stale;

  // Clear in flight from the grant frame on
  assign report_clears = !state.grant_valid || !frame_before(report.frame, state.grant_frame);

  assign arrival_inflight = (state.inflight > DEMAND_W'(arrival.granted_words)) ?
      state.inflight - DEMAND_W'(arrival.granted_words) : '0;

  // Add in-flight words, floored and saturated
  always_comb begin
    add_sum = $signed({2'b00, state.inflight}) + (DEMAND_W + 2)'(p2_q.add_words);
    if (add_sum[DEMAND_W+1]) begin
      add_inflight = '0;
    end else if (add_sum[DEMAND_W]) begin
      add_inflight = DEMAND_MAX;
    end else begin
      add_inflight = add_sum[DEMAND_W-1:0];
    end
  end

  // Age the report and the grant
  assign report_reached = frame_reached(state.report_frame, rx_q);
  assign report_expired = frame_reached(state.report_frame, age_threshold_q);
  assign grant_reached = frame_reached(state.grant_frame, rx_q);
  assign grant_expired = frame_reached(state.grant_frame, past_threshold_q);
  assign aged = age_enable_q && state.report_valid && report_reached && report_expired;
  assign grant_past = state.grant_valid && grant_reached && grant_expired;
  assign lost = grant_past && (state.inflight != '0);

  // Subtract alongside the frame tests, so one adder sits in this stage
  assign backlog_net = {1'b0, state.backlog} - {1'b0, state.inflight};

  always_comb begin
    if (!state.report_valid || aged) begin
      demand = '0;
    end else if (grant_past) begin
      demand = state.backlog;
    end else if (backlog_net[DEMAND_W]) begin
      demand = '0;
    end else begin
      demand = backlog_net[DEMAND_W-1:0];
    end
  end

  // Select the host word of the queue state
  always_comb begin
    unique case (p2_q.word)
      2'd0: table_word = 32'(state.backlog);
      2'd1: table_word = 32'(state.inflight);
      2'd2: table_word = {state.grant_frame, state.report_frame};
      default: table_word = 32'(demand);
    endcase
  end

  // Apply each operation
  always_comb begin
    write_valid = 1'b0;
    write_state = state;
    count_valid = 1'b0;
    count_index = COUNT_REPORTS;
    count_amount = DEMAND_W'(1);
    event_valid = 1'b0;
    event_type = EVT_REPORT_DROPPED;
    event_id = '0;
    used_push = 1'b0;

    if (p2_valid_q) begin
      unique case (p2_q.op)
        OP_RECORD: begin
          count_valid = 1'b1;
          if (dropped) begin
            event_valid = 1'b1;
            count_index = malformed ? COUNT_MALFORMED : unknown ? COUNT_UNKNOWN : COUNT_STALE;
            event_id = EVENT_ID_W'(count_index);
          end else if (is_report) begin
            write_valid = 1'b1;
            write_state.report_valid = 1'b1;
            write_state.backlog = p2_backlog_words_q;
            write_state.report_frame = report.frame;
            if (report_clears) begin
              write_state.inflight = '0;
            end
            count_index = COUNT_REPORTS;
          end else begin
            write_valid = 1'b1;
            write_state.inflight = arrival_inflight;
            count_index = COUNT_ARRIVALS;
            used_push = (arrival.status == ARRIVAL_RECEIVED) || (arrival.status == ARRIVAL_RUNT);
          end
        end
        OP_DEMAND: begin
          if (lost) begin
            write_valid = 1'b1;
            write_state.inflight = '0;
            count_valid = 1'b1;
            count_index = COUNT_LOST;
            count_amount = state.inflight;
            event_valid = 1'b1;
            event_type = EVT_INFLIGHT_LOST;
            event_id = EVENT_ID_W'(p2_q.queue);
          end
        end
        OP_ADD: begin
          write_valid = 1'b1;
          write_state.inflight = add_inflight;
          if (p2_q.add_granted) begin
            write_state.grant_valid = 1'b1;
            write_state.grant_frame = p2_q.add_frame;
          end
        end
        OP_CLEAR: begin
          write_valid = 1'b1;
          write_state = '0;
          if (p2_q.keep) begin
            write_state.backlog = state.backlog;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Register the write, and keep the writes a later read can miss. An operation
  // that writes nothing passes its state on unchanged, so every operation is kept.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= 1'b0;
      written_valid_q <= '0;
    end else begin
      write_valid_q   <= write_valid;
      written_valid_q <= {written_valid_q[FORWARDS-2:0], p2_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    written_queue_q[0] <= p2_q.queue;
    written_state_q[0] <= write_state;
    for (int k = 1; k < FORWARDS; k++) begin
      written_queue_q[k] <= written_queue_q[k-1];
      written_state_q[k] <= written_state_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  logic                         count_valid_q;
  logic   [COUNTER_INDEX_W-1:0] count_index_q;
  logic   [       DEMAND_W-1:0] count_amount_q;
  logic   [       DEMAND_W-1:0] demand_q;
  event_t                       event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_q <= '0;
      ack_q <= 1'b0;
      rdata_q <= '0;
      event_q <= '0;
      count_valid_q <= 1'b0;
      count_index_q <= '0;
      count_amount_q <= '0;
    end else begin
      if (p2_q.demand) begin
        demand_q <= p2_q.demand_zero ? '0 : demand;
      end

      ack_q <= (table_new && table_simple) || (p2_valid_q && (p2_q.op == OP_TABLE));
      if (table_new && table_simple) begin
        rdata_q <= table_req_i.write ? '0 : counter_read;
      end else if (p2_valid_q && (p2_q.op == OP_TABLE)) begin
        rdata_q <= table_word;
      end

      event_q.valid <= event_valid;
      event_q.event_type <= event_valid ? event_type : EVT_NONE;
      event_q.id <= event_id;
      event_q.frame <= rx_q;

      count_valid_q <= count_valid;
      count_index_q <= count_index;
      count_amount_q <= count_amount;
    end
  end

  // Step the saturating report counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        counter_q[k] <= '0;
      end
    end else if (count_valid_q) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (count_index_q == COUNTER_INDEX_W'(k)) begin
          counter_q[k] <= saturating_add(counter_q[k], count_amount_q);
        end
      end
    end
  end

  assign demand_words_o = demand_q;
  assign table_rsp_o.ack = ack_q;
  assign table_rsp_o.rdata = rdata_q;
  assign table_rsp_o.refused = 1'b0;
  assign event_o = event_q;

  // ---------------------------------------------------------------------------
  // Used bytes
  // ---------------------------------------------------------------------------

  byte_count_t used_entry;

  assign used_entry.queue = p2_q.queue;
  assign used_entry.bytes = COUNTER_W'(arrival.received_bytes);

  elw_fifo_sync #(
      .WIDTH($bits(byte_count_t)),
      .DEPTH(USED_DEPTH)
  ) u_used_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(used_push),
      .wr_ready_o(used_push_ready),
      .wr_data_i (used_entry),
      .rd_valid_o(used_valid_o),
      .rd_ready_i(used_ready_i),
      .rd_data_o (used_o),
      .level_o   (used_level)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ELW_ASSERT_STREAM(used_held, clk_i, rst_ni, used_valid_o, used_ready_i, used_o)
  `ELW_ASSERT(used_slot_reserved, clk_i, rst_ni, !used_push || used_push_ready)
  `ELW_ASSERT(lock_op_owned, clk_i, rst_ni,
              (demand_request_i || inflight_add_valid_i) |-> (lock_i && lock_owned))
  `ELW_ASSERT(lock_ops_apart, clk_i, rst_ni, !(demand_request_i && inflight_add_valid_i))
  `ELW_ASSERT_F(no_record_when_owned, clk_i, rst_ni,
                !((p0_record || p1_record || p2_record_op) && lock_owned))
  `ELW_ASSERT(no_ingest_in_clear, clk_i, rst_ni, clear_q |-> (s_report_tready_o == '0))
  `ELW_ASSERT(no_ingest_when_locked, clk_i, rst_ni, lock_i |-> (s_report_tready_o == '0))
  `ELW_ASSERT(table_ack_pulse, clk_i, rst_ni, ack_q |=> !ack_q)
  `ELW_ASSERT_F(table_ack_has_request, clk_i, rst_ni, !ack_q || table_busy_q)
  `ELW_ASSERT(one_ready, clk_i, rst_ni, $onehot0(s_report_tready_o))
  `ELW_ASSERT_KNOWN(outputs_known, clk_i, rst_ni, {s_report_tready_o, used_valid_o,
                                                   table_rsp_o.ack, event_o.valid})

endmodule
