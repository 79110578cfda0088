// Report ingest unit testbench

module tb_rpt;
  import elw_pkg::*;

  localparam int unsigned CHANNELS = 2;
  localparam int unsigned CLEAR_CYCLES = NUM_QUEUES;
  localparam int unsigned LOCK_WAIT = 8;
  localparam logic [DEMAND_W-1:0] DEMAND_MAX = '1;
  localparam longint unsigned COUNTER_MAX = 64'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                 clk;
  logic                                 rst_n;
  config_t                              config_value;
  frame_t                               rx_frame;
  logic                                 frame_tick;
  logic                                 timeline_restart;
  logic          [NUM_QUEUES-1:0]       queue_active;
  logic          [  CHANNELS-1:0]       tvalid;
  logic          [  CHANNELS-1:0]       tready;
  logic          [  CHANNELS-1:0]       tlast;
  logic          [  CHANNELS-1:0][63:0] tdata;
  logic                                 lock;
  logic                                 demand_request;
  queue_t                               demand_queue;
  logic          [  DEMAND_W-1:0]       demand_words;
  logic                                 inflight_add_valid;
  inflight_add_t                        inflight_add;
  logic                                 used_valid;
  logic                                 used_ready;
  byte_count_t                          used;
  table_req_t                           table_req;
  table_rsp_t                           table_rsp;
  event_t                               event_bus;

  elw_rpt #(
      .NUM_CHANNELS(CHANNELS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .config_i            (config_value),
      .rx_frame_i          (rx_frame),
      .frame_tick_i        (frame_tick),
      .timeline_restart_i  (timeline_restart),
      .queue_active_i      (queue_active),
      .s_report_tvalid_i   (tvalid),
      .s_report_tready_o   (tready),
      .s_report_tdata_i    (tdata),
      .s_report_tlast_i    (tlast),
      .lock_i              (lock),
      .demand_request_i    (demand_request),
      .demand_queue_i      (demand_queue),
      .demand_words_o      (demand_words),
      .inflight_add_valid_i(inflight_add_valid),
      .inflight_add_i      (inflight_add),
      .used_valid_o        (used_valid),
      .used_ready_i        (used_ready),
      .used_o              (used),
      .table_req_i         (table_req),
      .table_rsp_o         (table_rsp),
      .event_o             (event_bus)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the Report ingest section
  // ---------------------------------------------------------------------------

  logic                           m_report_valid[NUM_QUEUES];
  logic            [DEMAND_W-1:0] m_backlog     [NUM_QUEUES];
  rframe_t                        m_report_frame[NUM_QUEUES];
  logic            [DEMAND_W-1:0] m_inflight    [NUM_QUEUES];
  logic                           m_grant_valid [NUM_QUEUES];
  rframe_t                        m_grant_frame [NUM_QUEUES];
  longint unsigned                m_counter     [         8];
  byte_count_t                    expected_used [         $];
  event_t                         expected_event[         $];

  function automatic rframe_t rx16();
    return rframe_t'(rx_frame);
  endfunction

  // Signed distance from frame b forward to frame a
  function automatic int frame_distance(rframe_t a, rframe_t b);
    rframe_t difference;
    difference = a - b;
    return int'($signed(difference));
  endfunction

  function automatic void model_count(int index, longint unsigned amount);
    m_counter[index] = m_counter[index] + amount;
    if (m_counter[index] > COUNTER_MAX) begin
      m_counter[index] = COUNTER_MAX;
    end
  endfunction

  function automatic void model_event(event_type_e kind, int id);
    event_t item;
    item.valid = 1'b1;
    item.event_type = kind;
    item.id = EVENT_ID_W'(id);
    item.frame = rx16();
    expected_event.push_back(item);
  endfunction

  function automatic void model_clear(bit keep_backlog);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_report_valid[q] = 1'b0;
      m_report_frame[q] = '0;
      m_inflight[q] = '0;
      m_grant_valid[q] = 1'b0;
      m_grant_frame[q] = '0;
      if (!keep_backlog) begin
        m_backlog[q] = '0;
      end
    end
  endfunction

  function automatic void model_reset();
    model_clear(1'b0);
    for (int k = 0; k < 8; k++) begin
      m_counter[k] = 0;
    end
    expected_used.delete();
    expected_event.delete();
  endfunction

  function automatic logic [DEMAND_W-1:0] backlog_words(logic [BACKLOG_W-1:0] bytes);
    longint unsigned words;
    words = (longint'(bytes) + 7) / 8;
    return (words > longint'(DEMAND_MAX)) ? DEMAND_MAX : DEMAND_W'(words);
  endfunction

  function automatic void model_record(logic [63:0] data);
    report_rec_t report;
    arrival_rec_t arrival;
    queue_t q;
    bit malformed;
    report = report_rec_t'(data);
    arrival = arrival_rec_t'(data);
    q = report.queue;
    if (report.kind == UP_REPORT) begin
      malformed = (report.reserved != '0);
    end else begin
      malformed = (arrival.status == ARRIVAL_INVALID);
    end

    if (malformed) begin
      model_count(0, 1);
      model_event(EVT_REPORT_DROPPED, 0);
    end else if (!queue_active[q]) begin
      model_count(1, 1);
      model_event(EVT_REPORT_DROPPED, 1);
    end else if (report.kind == UP_REPORT) begin
      if (m_report_valid[q] && frame_distance(report.frame, m_report_frame[q]) < 0) begin
        model_count(2, 1);
        model_event(EVT_REPORT_DROPPED, 2);
      end else begin
        m_report_valid[q] = 1'b1;
        m_backlog[q] = backlog_words(report.backlog_bytes);
        m_report_frame[q] = report.frame;
        if (!m_grant_valid[q] || frame_distance(report.frame, m_grant_frame[q]) >= 0) begin
          m_inflight[q] = '0;
        end
        model_count(4, 1);
      end
    end else begin
      if (m_inflight[q] > DEMAND_W'(arrival.granted_words)) begin
        m_inflight[q] = m_inflight[q] - DEMAND_W'(arrival.granted_words);
      end else begin
        m_inflight[q] = '0;
      end
      model_count(5, 1);
      if (arrival.status == ARRIVAL_RECEIVED || arrival.status == ARRIVAL_RUNT) begin
        byte_count_t item;
        item.queue = q;
        item.bytes = COUNTER_W'(arrival.received_bytes);
        expected_used.push_back(item);
      end
    end
  endfunction

  function automatic bit model_grant_past(queue_t q);
    return m_grant_valid[q] && frame_distance(rx16(), m_grant_frame[q]) >= 2;
  endfunction

  function automatic logic [DEMAND_W-1:0] model_demand_value(queue_t q);
    logic [DEMAND_W-1:0] inflight;
    bit aged;
    inflight = model_grant_past(q) ? '0 : m_inflight[q];
    aged = (config_value.age_limit != 0) &&
        (frame_distance(rx16(), m_report_frame[q]) >= int'(config_value.age_limit));
    if (!m_report_valid[q] || aged || m_backlog[q] <= inflight) begin
      return '0;
    end
    return m_backlog[q] - inflight;
  endfunction

  function automatic logic [DEMAND_W-1:0] model_demand(queue_t q);
    logic [DEMAND_W-1:0] value;
    value = model_demand_value(q);
    if (model_grant_past(q) && m_inflight[q] != '0) begin
      model_count(3, longint'(m_inflight[q]));
      model_event(EVT_INFLIGHT_LOST, int'(q));
      m_inflight[q] = '0;
    end
    return value;
  endfunction

  function automatic void model_add(inflight_add_t add);
    longint sum;
    sum = longint'(m_inflight[add.queue]) + longint'(add.words);
    if (sum < 0) begin
      sum = 0;
    end
    if (sum > longint'(DEMAND_MAX)) begin
      sum = longint'(DEMAND_MAX);
    end
    m_inflight[add.queue] = DEMAND_W'(sum);
    if (add.granted) begin
      m_grant_valid[add.queue] = 1'b1;
      m_grant_frame[add.queue] = add.frame;
    end
  endfunction

  function automatic logic [31:0] model_state_word(queue_t q, int word);
    case (word)
      0: return 32'(m_backlog[q]);
      1: return 32'(m_inflight[q]);
      2: return {m_grant_frame[q], m_report_frame[q]};
      default: return 32'(model_demand_value(q));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  int unsigned                lock_age = 0;
  bit                         demand_pending        [RPT_LATENCY];
  logic        [DEMAND_W-1:0] demand_expected       [RPT_LATENCY];
  int unsigned                handshakes = 0;
  int unsigned                locked_handshakes = 0;
  int unsigned                reset_handshakes = 0;
  int                         owed_channel = -1;
  int unsigned                order_errors = 0;

  // Apply every accepted record and lock operation to the model in order
  always @(posedge clk) begin
    if (!rst_n) begin
      lock_age <= 0;
      for (int k = 0; k < RPT_LATENCY; k++) begin
        demand_pending[k] = 1'b0;
      end
      if ((tvalid & tready) != '0) begin
        reset_handshakes++;
      end
    end else begin
      if ($countones(tvalid & tready) > 1) begin
        check(1'b0, "two records accepted in one cycle");
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (tvalid[c] && tready[c]) begin
          model_record(tdata[c]);
          handshakes++;

          // A channel left waiting by the last record is served next
          if (owed_channel >= 0 && owed_channel != c) begin
            order_errors++;
          end
          owed_channel = tvalid[1-c] ? 1 - c : -1;
          if (lock && lock_age >= LOCK_WAIT) begin
            locked_handshakes++;
          end
        end
      end

      if (timeline_restart) begin
        model_clear(1'b1);
      end

      // Compare the demand returned RPT_LATENCY cycles after its request
      if (demand_pending[RPT_LATENCY-1]) begin
        check(demand_words == demand_expected[RPT_LATENCY-1], $sformatf(
              "demand %0d, expected %0d", demand_words, demand_expected[RPT_LATENCY-1]));
      end
      for (int k = RPT_LATENCY - 1; k > 0; k--) begin
        demand_pending[k]  = demand_pending[k-1];
        demand_expected[k] = demand_expected[k-1];
      end
      demand_pending[0] = demand_request;
      if (demand_request) begin
        demand_expected[0] = model_demand(demand_queue);
      end
      if (inflight_add_valid) begin
        model_add(inflight_add);
      end

      if (used_valid && used_ready) begin
        if (expected_used.size() == 0) begin
          check(1'b0, $sformatf("unexpected used bytes for queue %0d", used.queue));
        end else begin
          byte_count_t item;
          item = expected_used.pop_front();
          check(used == item, $sformatf(
                "used queue %0d bytes %0d, expected queue %0d bytes %0d",
                used.queue,
                used.bytes,
                item.queue,
                item.bytes
                ));
        end
      end

      if (event_bus.valid) begin
        if (expected_event.size() == 0) begin
          check(1'b0, $sformatf(
                "unexpected event type %0h id %0d", event_bus.event_type, event_bus.id));
        end else begin
          event_t item;
          item = expected_event.pop_front();
          check(event_bus == item, $sformatf(
                "event type %0h id %0d frame %0d, expected type %0h id %0d frame %0d",
                event_bus.event_type,
                event_bus.id,
                event_bus.frame,
                item.event_type,
                item.id,
                item.frame
                ));
        end
      end

      lock_age <= lock ? lock_age + 1 : 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record sources with held payloads
  // ---------------------------------------------------------------------------

  bit                 source_enable         [CHANNELS];
  int unsigned        source_rate = 50;
  int unsigned        used_ready_rate = 100;
  queue_t             source_queues         [       $];
  logic        [63:0] source_list           [CHANNELS] [$];

  function automatic logic [63:0] random_record();
    report_rec_t  report;
    arrival_rec_t arrival;
    int unsigned  pick;
    queue_t       q;
    q = source_queues[$urandom_range(source_queues.size()-1)];
    pick = $urandom_range(99);
    if (pick < 50) begin
      report.kind = UP_REPORT;
      report.queue = q;
      report.frame = rx16() - rframe_t'($urandom_range(3));
      report.reserved = ($urandom_range(99) < 3) ? 5'($urandom_range(31) | 1) : '0;
      case ($urandom_range(
          3
      ))
        0: report.backlog_bytes = $urandom_range(64);
        1: report.backlog_bytes = $urandom_range(200_000);
        2: report.backlog_bytes = $urandom;
        default: report.backlog_bytes = $urandom_range(20_000);
      endcase
      return 64'(report);
    end
    arrival.kind = UP_ARRIVAL;
    arrival.queue = q;
    arrival.frame = rx16() - 1'b1;
    pick = $urandom_range(99);
    arrival.status = (pick < 60) ? ARRIVAL_RECEIVED : (pick < 80) ? ARRIVAL_MISSING :
        (pick < 96) ? ARRIVAL_RUNT : ARRIVAL_INVALID;
    arrival.granted_words = len_t'($urandom_range(3000));
    arrival.received_bytes = RXBYTES_W'($urandom);
    return 64'(arrival);
  endfunction

  bit          source_clear = 1'b1;
  logic        source_valid        [CHANNELS];
  logic [63:0] source_data         [CHANNELS];
  logic        source_last         [CHANNELS];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_source
    always @(posedge clk) begin
      if (source_clear) begin
        source_valid[c] <= 1'b0;
      end else begin
        if (source_valid[c] && tready[c]) begin
          source_valid[c] <= 1'b0;
        end
        if ((!source_valid[c] || tready[c]) && ($urandom_range(99) < source_rate)) begin
          if (source_list[c].size() != 0) begin
            source_valid[c] <= 1'b1;
            source_data[c]  <= source_list[c].pop_front();
            source_last[c]  <= 1'(c);
          end else if (source_enable[c]) begin
            source_valid[c] <= 1'b1;
            source_data[c]  <= random_record();
            source_last[c]  <= 1'($urandom_range(1));
          end
        end
      end
    end

    assign tvalid[c] = source_valid[c];
    assign tdata[c]  = source_data[c];
    assign tlast[c]  = source_last[c];
  end

  always @(posedge clk) begin
    used_ready <= ($urandom_range(99) < used_ready_rate);
  end

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    cycles(3);
    model_reset();
    rst_n <= 1'b1;
  endtask

  // Wait until both sources are empty and the pipeline has drained
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((tvalid != '0 || source_list[0].size() != 0 || source_list[1].size() != 0 ||
            used_valid) && guard < 20_000) begin
      @(posedge clk);
      guard++;
    end
    cycles(4);
    check(guard < 20_000, "sources drained");
  endtask

  task automatic table_access(table_e table_id, bit write, int index, int word, logic [31:0] wdata,
                              output logic [31:0] rdata, output int unsigned wait_cycles);
    table_req.valid <= 1'b1;
    table_req.write <= write;
    table_req.table_id <= table_id;
    table_req.channel <= 1'b0;
    table_req.index <= 10'(index);
    table_req.word <= 2'(word);
    table_req.wdata <= wdata;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!table_rsp.ack && wait_cycles < 5000);
    rdata = table_rsp.rdata;
    table_req.valid <= 1'b0;
    check(wait_cycles < 5000, "table access acknowledged");
    @(posedge clk);
    check(!table_rsp.ack, "table ack is one pulse");
  endtask

  task automatic read_state(queue_t q, int word, output logic [31:0] value);
    int unsigned wait_cycles;
    table_access(TBL_QUEUE_STATE, 1'b0, int'(q), word, '0, value, wait_cycles);
  endtask

  task automatic check_queue(queue_t q);
    logic [31:0] value;
    for (int word = 0; word < 4; word++) begin
      read_state(q, word, value);
      check(value == model_state_word(q, word), $sformatf(
            "queue %0d word %0d is %0h, expected %0h", q, word, value, model_state_word(q, word)));
    end
  endtask

  task automatic check_counters();
    logic [31:0] value;
    int unsigned wait_cycles;
    for (int index = 0; index < 8; index++) begin
      table_access(TBL_COUNTERS, 1'b0, index, 0, '0, value, wait_cycles);
      check(value == 32'(m_counter[index]), $sformatf(
            "counter %0d is %0d, expected %0d", index, value, m_counter[index]));
    end
  endtask

  task automatic check_events_done();
    check(expected_event.size() == 0, $sformatf("%0d expected events missing", expected_event.size()
          ));
    check(expected_used.size() == 0, $sformatf(
          "%0d expected used records missing", expected_used.size()));
  endtask

  // Send records on one channel and wait for them to be taken
  task automatic send(int channel, logic [63:0] data);
    source_list[channel].push_back(data);
    drain();
  endtask

  function automatic logic [63:0] make_report(queue_t q, rframe_t frame,
                                              logic [BACKLOG_W-1:0] bytes);
    report_rec_t report;
    report = '0;
    report.kind = UP_REPORT;
    report.queue = q;
    report.frame = frame;
    report.backlog_bytes = bytes;
    return 64'(report);
  endfunction

  function automatic logic [63:0] make_arrival(queue_t q, arrival_status_e status,
                                               len_t granted_words, int received_bytes);
    arrival_rec_t arrival;
    arrival = '0;
    arrival.kind = UP_ARRIVAL;
    arrival.queue = q;
    arrival.frame = rx16();
    arrival.status = status;
    arrival.granted_words = granted_words;
    arrival.received_bytes = RXBYTES_W'(received_bytes);
    return 64'(arrival);
  endfunction

  task automatic set_rx(frame_t frame);
    rx_frame <= frame;
    cycles(3);
  endtask

  task automatic lock_take();
    lock <= 1'b1;
    cycles(LOCK_WAIT);
  endtask

  task automatic lock_release();
    demand_request <= 1'b0;
    inflight_add_valid <= 1'b0;
    cycles(RPT_LATENCY + 1);
    lock <= 1'b0;
    @(posedge clk);
  endtask

  // Drive one lock operation for the next cycle, leaving it to the caller to stop
  task automatic demand_op(queue_t q);
    demand_request <= 1'b1;
    demand_queue <= q;
    inflight_add_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic add_op(queue_t q, int words, bit granted, rframe_t frame);
    inflight_add_valid <= 1'b1;
    inflight_add.queue <= q;
    inflight_add.words <= (LEN_W + 2)'(words);
    inflight_add.granted <= granted;
    inflight_add.frame <= frame;
    demand_request <= 1'b0;
    @(posedge clk);
  endtask

  task automatic lock_idle();
    demand_request <= 1'b0;
    inflight_add_valid <= 1'b0;
  endtask

  // Read the demand outside the monitor for directed checks
  task automatic demand_read(queue_t q, output logic [DEMAND_W-1:0] value);
    demand_op(q);
    lock_idle();
    cycles(RPT_LATENCY - 1);
    @(negedge clk);
    value = demand_words;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_clear();
    logic [31:0] value;
    int unsigned wait_cycles;
    int unsigned blocked;
    $display("test reset_clear: table read and record in the first cycle after reset");
    rst_n <= 1'b0;
    cycles(2);
    model_reset();
    source_list[0].push_back(make_report(10'd3, 16'd1, 32'd80));
    rst_n <= 1'b1;
    table_access(TBL_QUEUE_STATE, 1'b0, 3, 0, '0, value, wait_cycles);
    check(value == 0, "state read after reset is zero");
    check(wait_cycles >= CLEAR_CYCLES, $sformatf(
          "state read waited %0d cycles for the clear", wait_cycles));
    blocked = wait_cycles;
    drain();
    check(reset_handshakes == 0, "no record accepted in reset");
    check(handshakes == 1, "record accepted after the clear");
    check_queue(10'd3);
    check(m_backlog[3] == 10, "model backlog of 80 bytes is 10 words");
    check_counters();
    $display("  state read acknowledged after %0d cycles", blocked);
  endtask

  task automatic test_drops();
    logic [63:0] record;
    report_rec_t report;
    $display("test drops: malformed, unknown and stale");
    model_reset();
    apply_reset();
    cycles(CLEAR_CYCLES + 4);
    record = make_report(10'd7, rx16(), 32'd100);
    report = report_rec_t'(record);
    report.reserved = 5'b00100;
    send(0, 64'(report));
    send(1, make_arrival(10'd7, ARRIVAL_INVALID, 16'd5, 100));
    send(0, make_report(10'd900, rx16(), 32'd64));
    send(1, make_arrival(10'd900, ARRIVAL_RECEIVED, 16'd5, 100));
    send(0, make_report(10'd7, rx16(), 32'd160));
    send(0, make_report(10'd7, rx16() - 1'b1, 32'd8));
    send(1, make_arrival(10'd7, ARRIVAL_RUNT, 16'd3, 77));
    send(1, make_arrival(10'd7, ARRIVAL_MISSING, 16'd3, 55));
    cycles(4);
    check(m_counter[0] == 2 && m_counter[1] == 2 && m_counter[2] == 1, "model drop counts 2, 2, 1");
    check(m_counter[4] == 1 && m_counter[5] == 2, "model accepted counts 1 report, 2 arrivals");
    check(m_backlog[7] == 20, "stale report left the backlog at 20 words");
    check_counters();
    check_queue(10'd7);
    check_queue(10'd900);
    check_events_done();
  endtask

  task automatic test_serial_wrap();
    $display("test serial_wrap: stale by serial order across the 16-bit wrap");
    set_rx(32'h0001_FFF0);
    send(0, make_report(10'd20, 16'hFFF0, 32'd800));
    send(0, make_report(10'd20, 16'h0003, 32'd1600));
    check(m_backlog[20] == 200 && m_report_frame[20] == 16'h0003, "report after the wrap is newer");
    send(1, make_report(10'd20, 16'hFFF8, 32'd8));
    check(m_backlog[20] == 200, "report before the wrap is stale");
    send(1, make_report(10'd20, 16'h0003, 32'd2400));
    check(m_backlog[20] == 300, "report of the stored frame is taken");
    send(0, make_report(10'd20, 16'h8003, 32'd8));
    check(m_backlog[20] == 300, "report exactly half a cycle back is stale");
    send(0, make_report(10'd20, 16'h8004, 32'd8));
    check(m_backlog[20] == 300, "report just under half a cycle back is stale");
    send(1, make_report(10'd20, 16'h8002, 32'd8));
    check(m_backlog[20] == 1 && m_report_frame[20] == 16'h8002,
          "report just under half a cycle ahead is newer");
    check_counters();
    check_queue(10'd20);
    check_events_done();
  endtask

  task automatic test_backlog_words();
    logic [BACKLOG_W-1:0] bytes[7] = '{0, 1, 8, 9, 134_217_720, 134_217_721, 32'hFFFF_FFFF};
    logic [ DEMAND_W-1:0] words[7] = '{0, 1, 1, 2, 24'hFF_FFFF, 24'hFF_FFFF, 24'hFF_FFFF};
    $display("test backlog_words: rounding up and saturation");
    for (int k = 0; k < 7; k++) begin
      send(k % CHANNELS, make_report(10'(40 + k), rx16(), bytes[k]));
      check(m_backlog[40+k] == words[k], $sformatf("model backlog for %0d bytes", bytes[k]));
      check_queue(10'(40 + k));
    end
  endtask

  task automatic test_inflight();
    rframe_t grant_frame;
    $display("test inflight: add, floor, grant frame, arrival and report clearing");
    grant_frame = rx16() + 16'd4;
    send(0, make_report(10'd60, rx16(), 32'd8000));
    lock_take();
    add_op(10'd60, 100, 1'b1, grant_frame);
    add_op(10'd61, 50, 1'b0, grant_frame);
    add_op(10'd60, -30, 1'b0, grant_frame + 1'b1);
    add_op(10'd61, -200, 1'b0, grant_frame);
    add_op(10'd62, 131_071, 1'b1, grant_frame);
    add_op(10'd62, -131_072, 1'b1, grant_frame + 16'd2);
    lock_release();
    check(m_inflight[60] == 70 && m_grant_frame[60] == grant_frame, "model in flight 70");
    check(m_inflight[61] == 0 && !m_grant_valid[61], "model in flight floored at 0");
    check(m_inflight[62] == 0 && m_grant_frame[62] == grant_frame + 16'd2,
          "model in flight floored and frame moved");
    check_queue(10'd60);
    check_queue(10'd61);
    check_queue(10'd62);

    send(1, make_arrival(10'd60, ARRIVAL_RECEIVED, 16'd20, 160));
    check(m_inflight[60] == 50, "arrival removes granted words");
    send(1, make_report(10'd60, grant_frame - 1'b1, 32'd4000));
    check(m_inflight[60] == 50, "report before the grant frame keeps the words in flight");
    check_queue(10'd60);
    send(1, make_arrival(10'd60, ARRIVAL_MISSING, 16'd80, 0));
    check(m_inflight[60] == 0, "arrival floors the words in flight at 0");
    lock_take();
    add_op(10'd60, 90, 1'b1, grant_frame);
    lock_release();
    send(0, make_report(10'd60, grant_frame, 32'd4000));
    check(m_inflight[60] == 0, "report at the grant frame clears the words in flight");
    lock_take();
    add_op(10'd63, 70, 1'b0, grant_frame);
    lock_release();
    send(1, make_report(10'd63, 16'h9000, 32'd800));
    check(m_inflight[63] == 0, "report with no grant frame clears the words in flight");
    check_queue(10'd63);
    check_queue(10'd60);
    check_counters();
    check_events_done();
  endtask

  task automatic test_ageing();
    logic [DEMAND_W-1:0] value;
    rframe_t report_frame;
    $display("test ageing: AGE_LIMIT against the receiver frame");
    report_frame = rx16();
    send(0, make_report(10'd70, report_frame, 32'd800));
    config_value.age_limit <= 8'd5;
    set_rx(rx_frame + 4);
    lock_take();
    demand_read(10'd70, value);
    check(value == 100, $sformatf("demand four frames old is %0d", value));
    lock_release();
    set_rx(rx_frame + 1);
    lock_take();
    demand_read(10'd70, value);
    check(value == 0, $sformatf("demand five frames old is %0d", value));
    lock_release();
    config_value.age_limit <= 8'd0;
    cycles(3);
    lock_take();
    demand_read(10'd70, value);
    check(value == 100, "ageing off keeps the demand");
    lock_release();
    config_value.age_limit <= 8'd5;
    set_rx(rx_frame - 6);
    lock_take();
    demand_read(10'd70, value);
    check(value == 100, "report ahead of the receiver frame does not age");
    lock_release();
    config_value.age_limit <= 8'd0;
    cycles(3);
    check_queue(10'd70);
  endtask

  task automatic test_grant_past();
    logic [DEMAND_W-1:0] value;
    rframe_t grant_frame;
    longint unsigned lost_before;
    $display("test grant_past: the two-frames-past rule");
    grant_frame = rx16() + 16'd3;
    send(0, make_report(10'd80, rx16(), 32'd800));
    lock_take();
    add_op(10'd80, 40, 1'b1, grant_frame);
    lock_idle();
    cycles(1);
    demand_read(10'd80, value);
    check(value == 60, "demand net of words in flight");
    lock_release();
    lost_before = m_counter[3];
    set_rx(rx_frame + 4);
    lock_take();
    demand_read(10'd80, value);
    check(value == 60, "one frame past keeps the words in flight");
    lock_release();
    set_rx(rx_frame + 1);
    lock_take();
    demand_read(10'd80, value);
    check(value == 100, "two frames past clears the words in flight");
    demand_read(10'd80, value);
    check(value == 100, "second read is unchanged");
    lock_release();
    check(m_counter[3] == lost_before + 40, "lost words counted once");
    check_counters();
    check_queue(10'd80);
    check_events_done();
  endtask

  // Lock operations on one queue in consecutive cycles exercise forwarding
  task automatic test_lock_forwarding();
    $display("test lock_forwarding: back-to-back operations on one queue");
    send(0, make_report(10'd90, rx16(), 32'd8000));
    lock_take();
    for (int k = 0; k < 200; k++) begin
      queue_t q;
      q = 10'(90 + $urandom_range(1));
      if ($urandom_range(1) == 0) begin
        demand_request <= 1'b1;
        inflight_add_valid <= 1'b0;
        demand_queue <= q;
      end else begin
        demand_request <= 1'b0;
        inflight_add_valid <= 1'b1;
        inflight_add.queue <= q;
        inflight_add.words <= (LEN_W + 2)'($signed($urandom_range(400)) - 200);
        inflight_add.granted <= 1'($urandom_range(1));
        inflight_add.frame <= rx16() - 16'($urandom_range(3));
      end
      @(posedge clk);
    end
    lock_release();
    check_queue(10'd90);
    check_queue(10'd91);
    check_counters();
    check_events_done();
  endtask

  // A host read waits for the first cycle the allocator leaves free
  task automatic test_table_while_locked();
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test table_while_locked: host read in a gap of sustained demand reads");
    lock_take();
    fork
      begin
        for (int k = 0; k < 200; k++) begin
          demand_request <= (k != 120);
          demand_queue   <= 10'(90 + (k % 2));
          @(posedge clk);
        end
        lock_idle();
      end
      begin
        cycles(20);
        table_access(TBL_QUEUE_STATE, 1'b0, 70, 0, '0, value, wait_cycles);
      end
    join
    lock_release();
    check(value == model_state_word(10'd70, 0), "host read while locked returns the backlog");
    check(wait_cycles >= 99 && wait_cycles <= 102 + RPT_LATENCY, $sformatf(
          "host read acknowledged %0d cycles after the request", wait_cycles));
    check_events_done();
  endtask

  task automatic test_counter_saturation();
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test counter_saturation: lost words hold at 2^32 - 1");
    lock_take();
    for (int round = 0; round < 257; round++) begin
      for (int k = 0; k < 129; k++) begin
        inflight_add_valid   <= 1'b1;
        inflight_add.queue   <= 10'd95;
        inflight_add.words   <= 18'sd131071;
        inflight_add.granted <= 1'b1;
        inflight_add.frame   <= rx16() - 16'd2;
        @(posedge clk);
      end
      inflight_add_valid <= 1'b0;
      demand_request <= 1'b1;
      demand_queue <= 10'd95;
      @(posedge clk);
      demand_request <= 1'b0;
    end
    lock_release();
    table_access(TBL_COUNTERS, 1'b0, 3, 0, '0, value, wait_cycles);
    check(value == 32'hFFFF_FFFF, $sformatf("lost words counter is %0h", value));
    check_counters();
    check_events_done();
  endtask

  task automatic test_table_writes();
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test table_writes: writes are acknowledged without effect");
    table_access(TBL_QUEUE_STATE, 1'b1, 60, 0, 32'h1234, value, wait_cycles);
    check(wait_cycles <= 2, "state write acknowledged at once");
    table_access(TBL_COUNTERS, 1'b1, 0, 0, 32'h1234, value, wait_cycles);
    check(wait_cycles <= 2, "counter write acknowledged at once");
    check_queue(10'd60);
    check_counters();
  endtask

  // Random traffic with lock phases and back-pressure on every port
  task automatic run_traffic(int unsigned phases);
    for (int phase = 0; phase < phases; phase++) begin
      int unsigned length;
      source_enable[0] = 1'b1;
      source_enable[1] = 1'b1;
      source_rate = $urandom_range(20, 100);
      used_ready_rate = $urandom_range(10, 100);
      cycles($urandom_range(100, 600));

      // Lock while traffic flows and check that nothing is taken after 8 cycles
      lock <= 1'b1;
      cycles(LOCK_WAIT);
      length = $urandom_range(20, 300);
      for (int k = 0; k < length; k++) begin
        queue_t q;
        int unsigned pick;
        q = source_queues[$urandom_range(source_queues.size()-1)];
        pick = $urandom_range(99);
        demand_request <= (pick < 45);
        demand_queue <= q;
        inflight_add_valid <= (pick >= 45) && (pick < 90);
        inflight_add.queue <= q;
        inflight_add.words <= (LEN_W + 2)'($signed($urandom_range(4000)) - 1000);
        inflight_add.granted <= ($urandom_range(3) != 0);
        inflight_add.frame <= rx16() + 16'($urandom_range(4)) - 16'd2;
        @(posedge clk);
      end
      lock_release();

      // Step the receiver frame while the sources pause
      if ($urandom_range(3) == 0) begin
        source_enable[0] = 1'b0;
        source_enable[1] = 1'b0;
        drain();
        set_rx(rx_frame + $urandom_range(1, 3));
      end
    end
    source_enable[0] = 1'b0;
    source_enable[1] = 1'b0;
    used_ready_rate  = 100;
    drain();
  endtask

  task automatic check_traffic_queues();
    for (int k = 0; k < source_queues.size(); k++) begin
      check_queue(source_queues[k]);
    end
    check_counters();
    check_events_done();
  endtask

  // Read the queues of the last records taken right at the eighth cycle of the lock
  task automatic test_lock_timing();
    int unsigned taken;
    $display("test lock_timing: records before the lock are applied by its eighth cycle");
    source_queues   = {10'd110, 10'd111};
    used_ready_rate = 100;
    for (int round = 0; round < 20; round++) begin
      source_enable[0] = 1'b1;
      source_enable[1] = 1'b1;
      source_rate = 100;
      cycles($urandom_range(20, 60));
      lock <= 1'b1;
      cycles(LOCK_WAIT);
      taken = handshakes;
      for (int k = 0; k < 6; k++) begin
        demand_request <= 1'b1;
        demand_queue   <= source_queues[k%2];
        @(posedge clk);
      end
      lock_release();
      check(handshakes == taken, "no record taken while the allocator reads");
    end
    source_enable[0] = 1'b0;
    source_enable[1] = 1'b0;
    drain();
    check(locked_handshakes == 0, "no record taken from the eighth cycle of the lock");
    check_traffic_queues();
  endtask

  task automatic test_random_traffic();
    $display("test random_traffic: both channels, lock phases, random tvalid and tready");
    source_queues = {10'd100, 10'd101, 10'd102, 10'd103, 10'd104, 10'd900, 10'd1023, 10'd0};
    run_traffic(30);
    check(locked_handshakes == 0, "no record taken while the allocator owns the state");
    check(order_errors == 0, $sformatf("%0d records taken out of round-robin order", order_errors));
    $display("  %0d records accepted so far", handshakes);
    check_traffic_queues();
  endtask

  task automatic test_timeline_restart();
    int unsigned start;
    int unsigned first_take;
    $display("test timeline_restart: frame-stamped state cleared in mid-traffic");
    source_enable[0] = 1'b1;
    source_enable[1] = 1'b1;
    source_rate = 100;
    cycles(200);
    timeline_restart <= 1'b1;
    @(posedge clk);
    timeline_restart <= 1'b0;
    start = handshakes;
    cycles(CLEAR_CYCLES);
    first_take = handshakes;
    check(first_take <= start + 1, $sformatf(
          "%0d records taken during the clear", first_take - start));
    cycles(200);
    source_enable[0] = 1'b0;
    source_enable[1] = 1'b0;
    drain();
    check_traffic_queues();
    check_queue(10'd60);
    check_queue(10'd80);
    check(m_backlog[41] == 1 && !m_report_valid[41], "backlog kept, report valid cleared");
    check_queue(10'd41);
  endtask

  task automatic test_reset_traffic();
    $display("test reset_traffic: reset in mid-traffic and the first cycle after it");
    source_enable[0] = 1'b1;
    source_enable[1] = 1'b1;
    source_rate = 80;
    used_ready_rate = 50;
    cycles(300);
    rst_n <= 1'b0;
    cycles(2);
    model_reset();
    rst_n <= 1'b1;
    cycles(CLEAR_CYCLES + 4);
    run_traffic(6);
    check(reset_handshakes == 0, "no record accepted in reset");
    check_traffic_queues();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_rpt: seed %0d", seed);

    rst_n = 1'b0;
    config_value = '0;
    rx_frame = 32'd1000;
    frame_tick = 1'b0;
    timeline_restart = 1'b0;
    queue_active = '1;
    queue_active[900] = 1'b0;
    lock = 1'b0;
    demand_request = 1'b0;
    demand_queue = '0;
    inflight_add_valid = 1'b0;
    inflight_add = '0;
    table_req = '0;
    source_enable[0] = 1'b0;
    source_enable[1] = 1'b0;
    model_reset();
    cycles(3);
    source_clear = 1'b0;

    test_reset_clear();
    test_drops();
    test_serial_wrap();
    test_backlog_words();
    test_inflight();
    test_ageing();
    test_grant_past();
    test_lock_forwarding();
    test_table_writes();
    test_table_while_locked();
    test_counter_saturation();
    test_lock_timing();
    test_random_traffic();
    test_timeline_restart();
    test_reset_traffic();

    $finish;
  end

  // Stop a hung run
  initial begin
    #20_000_000;
    $display("timeout");
    failed++;
    $finish;
  end

  // Report last, after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
