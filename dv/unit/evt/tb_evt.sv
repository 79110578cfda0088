// Event unit testbench

module tb_evt;
  import elw_pkg::*;

  localparam int CHANNELS = 2;
  localparam int SOURCES = 6 + 3 * CHANNELS;
  localparam int PLACEMENT = 6;
  localparam int DEPTH = 64;
  localparam int STREAMS = CHANNELS + 2;
  localparam int USED = CHANNELS;
  localparam int MISS = CHANNELS + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic [CHANNELS-1:0] granted_valid;
  logic [CHANNELS-1:0] granted_ready;
  byte_count_t granted[CHANNELS];
  logic used_valid;
  logic used_ready;
  byte_count_t used;
  logic miss_valid;
  logic miss_ready;
  queue_t miss_queue;
  logic [CHANNELS-1:0] rx_valid;
  rx_event_t rx_event[CHANNELS];
  event_t bus[SOURCES];
  table_req_t table_req;
  table_rsp_t table_rsp;
  logic irq;

  elw_evt #(
      .NUM_CHANNELS (CHANNELS),
      .EVENT_SOURCES(SOURCES)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .rx_frame_i        ('0),
      .timeline_restart_i(1'b0),
      .granted_valid_i   (granted_valid),
      .granted_ready_o   (granted_ready),
      .granted_i         (granted),
      .used_valid_i      (used_valid),
      .used_ready_o      (used_ready),
      .used_i            (used),
      .miss_valid_i      (miss_valid),
      .miss_ready_o      (miss_ready),
      .miss_queue_i      (miss_queue),
      .rx_event_valid_i  (rx_valid),
      .rx_event_i        (rx_event),
      .event_i           (bus),
      .table_req_i       (table_req),
      .table_rsp_o       (table_rsp),
      .irq_o             (irq)
  );

  // ---------------------------------------------------------------------------
  // Checks and clock
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  longint granted_model[NUM_QUEUES];
  longint used_model[NUM_QUEUES];
  int miss_model[NUM_QUEUES];
  int active_model[NUM_ONUS];
  int deactivated_model[NUM_ONUS];
  longint unexpected_model[CHANNELS];
  event_t expected_events[SOURCES+CHANNELS][$];
  int produced = 0;
  int drops_before = 0;

  // Byte and miss streams with random valid and ready held per AXI4-Stream
  bit traffic = 0;
  int hot_queue = -1;
  longint max_bytes = 65535;
  bit stream_valid[STREAMS];
  bit handshake[STREAMS];

  function automatic queue_t pick_queue();
    if (hot_queue >= 0) return queue_t'(hot_queue);
    return ($urandom_range(9) < 7) ? queue_t'($urandom_range(7)) : queue_t'($urandom);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < CHANNELS; c++) begin
      handshake[c] = granted_valid[c] && granted_ready[c];
      if (handshake[c]) begin
        granted_model[granted[c].queue] = (granted_model[granted[c].queue] +
                                           longint'(granted[c].bytes)) & 64'hFFFF_FFFF_FFFF;
      end
    end
    handshake[USED] = used_valid && used_ready;
    if (handshake[USED]) begin
      used_model[used.queue] = (used_model[used.queue] + longint'(used.bytes)) & 64'hFFFF_FFFF_FFFF;
    end
    handshake[MISS] = miss_valid && miss_ready;
    if (handshake[MISS] && miss_model[miss_queue] < 65535) miss_model[miss_queue]++;
  end

  always @(negedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (handshake[s] || !stream_valid[s]) begin
        stream_valid[s] = traffic && ($urandom_range(9) < 6);
        if (s < CHANNELS) begin
          granted[s].queue = pick_queue();
          granted[s].bytes =
              COUNTER_W'($urandom_range(int'(max_bytes > 'h7fff_ffff ? 'h7fff_ffff : max_bytes)));
          if (max_bytes > 'h7fff_ffff && $urandom_range(3) == 0) begin
            granted[s].bytes = {$urandom, $urandom} & COUNTER_W'(max_bytes);
          end
        end else if (s == USED) begin
          used.queue = pick_queue();
          used.bytes =
              COUNTER_W'($urandom_range(int'(max_bytes > 'h7fff_ffff ? 'h7fff_ffff : max_bytes)));
        end else begin
          miss_queue = pick_queue();
        end
        handshake[s] = 0;
      end
    end
    for (int c = 0; c < CHANNELS; c++) granted_valid[c] = stream_valid[c];
    used_valid = stream_valid[USED];
    miss_valid = stream_valid[MISS];
  end

  // ---------------------------------------------------------------------------
  // Host table access
  // ---------------------------------------------------------------------------

  task automatic access (table_e table_id, int index, int word, bit write, logic [31:0] wdata,
                         output logic [31:0] rdata);
    int waited = 0;
    table_req = '0;
    table_req.valid = 1'b1;
    table_req.write = write;
    table_req.table_id = table_id;
    table_req.index = 10'(index);
    table_req.word = 2'(word);
    table_req.wdata = wdata;
    do begin
      @(negedge clk);
      waited++;
    end while (!table_rsp.ack && waited < 5000);
    check(table_rsp.ack, $sformatf("no answer from table %s", table_id.name()));
    rdata = table_rsp.rdata;
    table_req = '0;
    @(negedge clk);
  endtask

  task automatic read(input table_e table_id, input int index, input int word,
                      output logic [31:0] rdata);
    access (table_id, index, word, 1'b0, '0, rdata);
  endtask

  task automatic write(table_e table_id, int index, int word, logic [31:0] wdata);
    logic [31:0] rdata;
    access (table_id, index, word, 1'b1, wdata, rdata);
  endtask

  // Pop one event, an invalid one when the FIFO is empty
  task automatic pop_event(output event_t seen);
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] word3;
    seen = '0;
    read(TBL_EVENT, 0, 0, word0);
    if (!word0[31]) return;
    read(TBL_EVENT, 0, 1, word1);
    read(TBL_EVENT, 0, 3, word3);
    check(word3[31:EVENT_DATA_W] == '0, $sformatf("EVENT_DATA reserved bits read %h", word3));
    seen = '{
        valid: 1'b1,
        event_type: event_type_e'(word0[23:16]),
        id: word0[15:0],
        frame: word1[15:0],
        data: word3[EVENT_DATA_W-1:0]
    };
  endtask

  // Pop one event and match it with the head of its source
  task automatic pop_and_match(output bit got);
    event_t seen;
    bit found = 0;
    pop_event(seen);
    got = seen.valid;
    if (!got) return;
    foreach (expected_events[s]) begin
      if (!found && expected_events[s].size() > 0 && expected_events[s][0] == seen) begin
        void'(expected_events[s].pop_front());
        found = 1;
      end
    end
    check(found, $sformatf("popped event %p is not the next of any source", seen));
  endtask

  task automatic drain_events(output int count);
    bit got;
    count = 0;
    do begin
      pop_and_match(got);
      if (got) count++;
    end while (got);
  endtask

  function automatic string describe(event_t item);
    if (!item.valid) return "no event";
    return $sformatf(
        "%s id %0d frame %0d data %0h", item.event_type.name(), item.id, item.frame, item.data
    );
  endfunction

  // Pop every event and match each with the next one in raise order
  event_t ordered_events[$];

  task automatic drain_in_order(output int count);
    event_t seen;
    event_t want;
    count = 0;
    forever begin
      pop_event(seen);
      if (!seen.valid) break;
      want = (ordered_events.size() > 0) ? ordered_events.pop_front() : '0;
      check(seen == want, $sformatf(
            "pop %0d is %s, expected %s", count, describe(seen), describe(want)));
      count++;
    end
    check(ordered_events.size() == 0, $sformatf("%0d events never popped", ordered_events.size()));
    ordered_events.delete();
  endtask

  // Read the drop count and level a few cycles after a burst
  task automatic check_status(int drops, int level, string what);
    logic [31:0] value;
    repeat (4) @(negedge clk);
    read(TBL_EVENT, 0, 2, value);
    check(value == {16'(drops), 16'(level)}, $sformatf(
          "%s: drops %0d level %0d, expected %0d and %0d",
          what,
          value[31:16],
          value[15:0],
          drops,
          level
          ));
  endtask

  function automatic int pending_events();
    int total = 0;
    foreach (expected_events[s]) total += expected_events[s].size();
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  task automatic raise(int source, event_type_e kind, int id, int frame, int data);
    bus[source] = '{
        valid: 1'b1,
        event_type: kind,
        id: 16'(id),
        frame: 16'(frame),
        data: EVENT_DATA_W'(data)
    };
    produced++;
  endtask

  task automatic pulse_bus(int source, event_type_e kind, int id, int frame, bit expect_kept);
    raise(source, kind, id, frame, $urandom);
    if (expect_kept) expected_events[source].push_back(bus[source]);
  endtask

  // Raise one event that the FIFO must keep in raise order
  task automatic pulse_ordered(int source, event_type_e kind, int id, int frame, int data);
    raise(source, kind, id, frame, data);
    ordered_events.push_back(bus[source]);
  endtask

  task automatic clear_bus();
    foreach (bus[s]) bus[s] = '0;
  endtask

  int rx_sequence = 0;

  // Receiver results on both channels, counted by the model as they are given
  task automatic rx_burst(int cycles, int percent, bit expect_events);
    for (int t = 0; t < cycles; t++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        rx_valid[c] = ($urandom_range(99) < percent);
        rx_event[c] = '0;
        if (rx_valid[c]) begin
          int pick;
          pick = $urandom_range(9);
          rx_event[c].kind = (pick < 5) ? RX_MISSING : (pick < 7) ? RX_UNEXPECTED :
              (pick < 9) ? RX_MATCH : RX_RANGING;
          rx_event[c].onu = onu_t'($urandom_range(31));
          rx_event[c].deactivated = ($urandom_range(3) == 0);
          rx_event[c].frame = rframe_t'(rx_sequence++);
          if (rx_event[c].kind == RX_MISSING) begin
            if (rx_event[c].deactivated) begin
              if (deactivated_model[rx_event[c].onu] < 65535) deactivated_model[rx_event[c].onu]++;
            end else begin
              if (active_model[rx_event[c].onu] < 65535) active_model[rx_event[c].onu]++;
              if (expect_events) begin
                expected_events[SOURCES+c].push_back('{valid: 1'b1, event_type: EVT_MISSING_BURST,
                                                     id: EVENT_ID_W'(rx_event[c].onu),
                                                     frame: rx_event[c].frame, data: '0});
              end
            end
          end else if (rx_event[c].kind == RX_UNEXPECTED) begin
            unexpected_model[c]++;
            if (expect_events) begin
              expected_events[SOURCES+c].push_back(
                  '{valid: 1'b1, event_type: EVT_UNEXPECTED_DELIM, id: EVENT_ID_W'(c),
                  frame: rx_event[c].frame, data: '0});
            end
          end
        end
      end
      @(negedge clk);
    end
    rx_valid = '0;
  endtask

  // Check one queue's four words against the model
  task automatic check_queue(int queue);
    logic [31:0] words[4];
    longint granted_seen;
    longint used_seen;
    for (int w = 0; w < 4; w++) read(TBL_QUEUE_STATS, queue, w, words[w]);
    granted_seen = {words[1][15:0], words[0]};
    used_seen = {words[3][15:0], words[2]};
    check(
        granted_seen == granted_model[queue] && used_seen == used_model[queue] &&
          int'(words[3][31:16]) == miss_model[queue],
        $sformatf(
        "queue %0d: granted %0d used %0d misses %0d, expected %0d %0d %0d",
        queue,
        granted_seen,
        used_seen,
        words[3][31:16],
        granted_model[queue],
        used_model[queue],
        miss_model[queue]
        ));
  endtask

  task automatic settle();
    traffic = 0;
    repeat (40) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    logic [31:0] value;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    granted_valid = '0;
    used_valid = 1'b0;
    miss_valid = 1'b0;
    foreach (granted[c]) granted[c] = '0;
    used = '0;
    miss_queue = '0;
    rx_valid = '0;
    foreach (rx_event[c]) rx_event[c] = '0;
    clear_bus();
    table_req = '0;
    foreach (granted_model[q]) begin
      granted_model[q] = 0;
      used_model[q] = 0;
      miss_model[q] = 0;
    end
    foreach (active_model[o]) begin
      active_model[o] = 0;
      deactivated_model[o] = 0;
    end
    foreach (unexpected_model[c]) unexpected_model[c] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (1100) @(negedge clk);
    $display("tb_evt: seed %0d", seed);
    read(TBL_EVENT, 0, 3, value);
    check(value == 32'd0, $sformatf("EVENT_DATA reads %h after reset", value));

    // Counters under concurrent sources, read while they change
    $display("cycle %0d: counters under traffic", cycle);
    traffic = 1;
    for (int r = 0; r < 300; r++) begin
      int queue;
      longint low;
      longint seen;
      logic [31:0] upper;
      queue = $urandom_range(7);
      low   = granted_model[queue];
      read(TBL_QUEUE_STATS, queue, 0, value);
      read(TBL_QUEUE_STATS, queue, 1, upper);
      seen = {upper[15:0], value};
      check(seen >= low && seen <= granted_model[queue], $sformatf(
            "queue %0d read %0d outside %0d to %0d", queue, seen, low, granted_model[queue]));
      repeat ($urandom_range(20)) @(negedge clk);
    end

    // Large byte counts carry through every half of the counters
    max_bytes = 64'h0000_FFFF_FFFF_FFFF;
    repeat (3000) @(negedge clk);
    settle();
    for (int q = 0; q < 8; q++) check_queue(q);
    for (int k = 0; k < 40; k++) check_queue($urandom_range(NUM_QUEUES - 1));

    // Latch on read: words 1 to 3 keep the entry latched by word 0
    $display("cycle %0d: latch on read", cycle);
    begin
      logic [31:0] words[4];
      longint snapshot_granted;
      longint snapshot_used;
      int snapshot_misses;
      snapshot_granted = granted_model[5];
      snapshot_used = used_model[5];
      snapshot_misses = miss_model[5];
      read(TBL_QUEUE_STATS, 5, 0, words[0]);
      hot_queue = 5;
      traffic   = 1;
      repeat (300) @(negedge clk);
      settle();
      check(granted_model[5] != snapshot_granted, "queue 5 changed after the latch");
      for (int w = 1; w < 4; w++) read(TBL_QUEUE_STATS, 5, w, words[w]);
      check(
          {words[1][15:0], words[0]} == snapshot_granted &&
            {words[3][15:0], words[2]} == snapshot_used &&
            int'(words[3][31:16]) == snapshot_misses,
          "words 1 to 3 come from the latch");
      check_queue(5);
      hot_queue = -1;
    end

    // Writes to the read-only tables change nothing
    write(TBL_QUEUE_STATS, 5, 0, 32'hFFFF_FFFF);
    check_queue(5);

    // Deadline misses saturate
    $display("cycle %0d: miss saturation", cycle);
    hot_queue = 1000;
    max_bytes = 16;
    traffic   = 1;
    while (miss_model[1000] < 65535) @(negedge clk);
    repeat (200) @(negedge clk);
    settle();
    check_queue(1000);
    hot_queue = -1;

    // Missing bursts and unexpected delimiters, with their events
    $display("cycle %0d: receiver results", cycle);
    for (int b = 0; b < 30; b++) begin
      rx_burst(8, 25, 1);
      drain_events(count);
    end
    repeat (20) @(negedge clk);
    drain_events(count);
    check(pending_events() == 0, $sformatf("%0d receiver events never popped", pending_events()));
    read(TBL_EVENT, 0, 2, value);
    check(value == 32'd0, $sformatf("no receiver event dropped, status %h", value));
    for (int o = 0; o < 32; o++) begin
      read(TBL_ONU_STATS, o, 0, value);
      check(int'(value[15:0]) == active_model[o] && int'(value[31:16]) == deactivated_model[o],
            $sformatf(
            "ONU %0d: %0d active %0d deactivated, expected %0d %0d",
            o,
            value[15:0],
            value[31:16],
            active_model[o],
            deactivated_model[o]
            ));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      read(TBL_ONU_STATS, NUM_ONUS + c, 0, value);
      check(longint'(value) == unexpected_model[c], $sformatf(
            "channel %0d unexpected delimiters %0d, expected %0d", c, value, unexpected_model[c]));
    end
    read(TBL_ONU_STATS, NUM_ONUS + CHANNELS, 0, value);
    check(value == '0, "ONU statistics past the last channel read zero");

    // Deactivated misses saturate and raise no event
    for (int t = 0; t < 65540; t++) begin
      rx_valid[0] = 1'b1;
      rx_event[0] = '0;
      rx_event[0].kind = RX_MISSING;
      rx_event[0].onu = 8'd200;
      rx_event[0].deactivated = 1'b1;
      if (deactivated_model[200] < 65535) deactivated_model[200]++;
      @(negedge clk);
    end
    rx_valid = '0;
    repeat (20) @(negedge clk);
    read(TBL_ONU_STATS, 200, 0, value);
    check(value == {16'hFFFF, 16'h0000}, $sformatf("ONU 200 saturated at %h", value));
    read(TBL_EVENT, 0, 2, value);
    check(value[15:0] == 16'd0, "deactivated misses raise no event");

    // Several sources in one cycle, no loss while the FIFO has room
    $display("cycle %0d: event bus", cycle);
    begin
      int last_pulse [SOURCES];
      int serial = 0;
      foreach (last_pulse[s]) last_pulse[s] = -100;
      for (int round = 0; round < 20; round++) begin
        int sent = 0;
        for (int t = 0; t < 80 && sent < 50; t++) begin
          for (int s = 0; s < SOURCES; s++) begin
            if (t - last_pulse[s] > SOURCES && $urandom_range(3) == 0) begin
              pulse_bus(s, EVT_GRANT_REFUNDED, (s << 12) | (serial & 12'hFFF), serial, 1);
              serial++;
              last_pulse[s] = t;
              sent++;
            end
          end
          @(negedge clk);
          clear_bus();
        end
        foreach (last_pulse[s]) last_pulse[s] = -100;
        repeat (SOURCES * 4) @(negedge clk);
        drain_events(count);
      end
      check(pending_events() == 0, $sformatf("%0d bus events lost", pending_events()));
      read(TBL_EVENT, 0, 2, value);
      check(value == 32'd0, $sformatf("no drops and an empty FIFO, status %h", value));
    end

    // Both placement channels suspend items in the same cycles, back to back
    $display("cycle %0d: placement events of both channels in every cycle", cycle);
    for (int round = 0; round < 4; round++) begin
      int cycles;
      cycles = (round == 0) ? DEPTH / CHANNELS : $urandom_range(4, DEPTH / CHANNELS);
      for (int t = 0; t < cycles; t++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          pulse_ordered(PLACEMENT + c, EVT_ITEM_SUSPENDED, $urandom_range(NUM_QUEUES - 1), t, c);
        end
        @(negedge clk);
        clear_bus();
      end
      check_status(0, cycles * CHANNELS, $sformatf("%0d suspensions on each channel", cycles));
      drain_in_order(count);
      check(count == cycles * CHANNELS, $sformatf(
            "%0d suspensions popped, expected %0d", count, cycles * CHANNELS));
    end

    // Every source in every cycle, up to a full FIFO
    $display("cycle %0d: every source in every cycle", cycle);
    for (int t = 0; t < DEPTH / SOURCES; t++) begin
      for (int s = 0; s < SOURCES; s++) begin
        pulse_ordered(s, EVT_GRANT_REFUNDED, (s << 8) | t, t, $urandom);
      end
      @(negedge clk);
      clear_bus();
    end
    check_status(0, DEPTH / SOURCES * SOURCES, $sformatf(
                 "every source for %0d cycles", DEPTH / SOURCES));
    drain_in_order(count);

    // A FIFO that fills within a cycle keeps the earlier sources of that cycle
    $display("cycle %0d: FIFO filled within a cycle", cycle);
    begin
      int free;
      free = $urandom_range(1, SOURCES - 1);
      for (int t = 0; t < DEPTH - free; t++) begin
        pulse_ordered(PLACEMENT, EVT_ITEM_SUSPENDED, t, t, 0);
        @(negedge clk);
        clear_bus();
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (s < free) begin
          pulse_ordered(s, EVT_GRANT_REFUNDED, s, 16'hF000, s);
        end else begin
          pulse_bus(s, EVT_GRANT_REFUNDED, s, 16'hF000, 0);
        end
      end
      @(negedge clk);
      clear_bus();
      check_status(SOURCES - free, DEPTH, $sformatf("%0d free entries and %0d events", free, SOURCES
                   ));
      drain_in_order(count);
      drops_before = SOURCES - free;
    end

    // Event data of ranging results, kept until the next valid pop
    $display("cycle %0d: event data", cycle);
    begin
      logic [EVENT_DATA_W-1:0] data_values[4] = '{20'hFFFFF, 20'h80000, 20'h7FFFF, 20'h00001};
      foreach (data_values[k]) begin
        bus[k%SOURCES] = '{
            valid: 1'b1,
            event_type: EVT_RANGING_RESULT,
            id: 16'(k + 40),
            frame: 16'(k),
            data: data_values[k]
        };
        @(negedge clk);
        clear_bus();
        repeat (SOURCES * 2) @(negedge clk);
        read(TBL_EVENT, 0, 0, value);
        check(value == {1'b1, 7'd0, EVT_RANGING_RESULT, 16'(k + 40)}, $sformatf(
              "ranging result %0d pops as %h", k, value));
        read(TBL_EVENT, 0, 3, value);
        check(value == 32'(data_values[k]), $sformatf(
              "EVENT_DATA %h, expected %h", value, data_values[k]));
      end
      read(TBL_EVENT, 0, 0, value);
      check(value == 32'd0, "the FIFO is empty after the ranging results");
      read(TBL_EVENT, 0, 3, value);
      check(value == 32'h0000_0001, $sformatf("EVENT_DATA kept over an empty pop, reads %h", value
            ));
      read(TBL_EVENT, 0, 1, value);
      check(value == 32'd3, $sformatf("EVENT_HI kept over an empty pop, reads %h", value));
      write(TBL_EVENT, 0, 3, 32'hFFFF_FFFF);
      read(TBL_EVENT, 0, 3, value);
      check(value == 32'h0000_0001, "a write to EVENT_DATA changes nothing");
    end

    // Overflow: the FIFO holds 64, and a full FIFO drops and counts the rest
    $display("cycle %0d: overflow", cycle);
    for (int t = 0; t < 70; t++) begin
      pulse_bus(t % SOURCES, EVT_GRANT_REFUNDED, t, t, 0);
      @(negedge clk);
      clear_bus();
      @(negedge clk);
    end
    repeat (10) @(negedge clk);
    read(TBL_EVENT, 0, 2, value);
    check(value == {16'(drops_before + 6), 16'd64}, $sformatf(
          "70 events: drops %0d level %0d", value[31:16], value[15:0]));

    // A burst from every source into a full FIFO drops every event
    for (int t = 0; t < 20; t++) begin
      for (int s = 0; s < SOURCES; s++) pulse_bus(s, EVT_GRANT_REFUNDED, s, t, 0);
      @(negedge clk);
      clear_bus();
    end
    repeat (SOURCES * 4) @(negedge clk);
    read(TBL_EVENT, 0, 2, value);
    check(value == {16'(drops_before + 6 + 20 * SOURCES), 16'd64}, $sformatf(
          "after %0d more events: drops %0d level %0d", 20 * SOURCES, value[31:16], value[15:0]));
    for (int t = 0; t < 6000; t++) begin
      for (int s = 0; s < SOURCES; s++) pulse_bus(s, EVT_GRANT_REFUNDED, s, t, 0);
      @(negedge clk);
      clear_bus();
    end
    repeat (SOURCES * 4) @(negedge clk);
    read(TBL_EVENT, 0, 2, value);
    check(value == {16'hFFFF, 16'd64}, $sformatf("drop count saturates, status %h", value));
    count = 0;
    do begin
      read(TBL_EVENT, 0, 0, value);
      if (value[31]) count++;
    end while (value[31]);
    check(count == 64, $sformatf("%0d events popped from a full FIFO", count));
    check(value == 32'd0, "an empty FIFO pops an invalid word");

    // Interrupt causes, mask and write-one-to-clear
    $display("cycle %0d: interrupts", cycle);
    write(TBL_EVENT, 1, 0, 32'hFF);
    read(TBL_EVENT, 1, 0, value);
    check(value == 32'd0, $sformatf("status clears to zero, reads %h", value));
    write(TBL_EVENT, 1, 1, 32'h5A);
    read(TBL_EVENT, 1, 1, value);
    check(value == 32'h5A, "mask reads back");
    write(TBL_EVENT, 1, 1, 32'h00);
    begin
      event_type_e kinds[8];
      int bits[8];
      kinds = '{
          EVT_COMMIT_DONE,
          EVT_COMMIT_REFUSED,
          EVT_MAP_FALLBACK,
          EVT_MAP_LOST,
          EVT_DEADLINE_MISS,
          EVT_TIME_STEP,
          EVT_TIMELINE_RESTART,
          EVT_GRANT_REFUNDED
      };
      bits = '{
          IRQ_COMMIT,
          IRQ_COMMIT,
          IRQ_MAP_FALLBACK,
          IRQ_MAP_LOST,
          IRQ_DEADLINE_MISS,
          IRQ_TIME,
          IRQ_TIME,
          -1
      };
      for (int k = 0; k < 8; k++) begin
        logic [7:0] want;
        want = (bits[k] >= 0) ? 8'(1 << bits[k]) : 8'h00;
        want |= 8'(1 << IRQ_EVENT_FIFO);
        pulse_bus($urandom_range(SOURCES - 1), kinds[k], k, k, 1);
        @(negedge clk);
        clear_bus();
        repeat (6) @(negedge clk);
        read(TBL_EVENT, 1, 0, value);
        check(value[7:0] == want, $sformatf(
              "%s sets status %h, expected %h", kinds[k].name(), value[7:0], want));
        check(!irq, "no interrupt while masked");
        if (bits[k] >= 0) begin
          write(TBL_EVENT, 1, 1, 32'(1 << bits[k]));
          repeat (3) @(negedge clk);
          check(irq, $sformatf("interrupt for %s when unmasked", kinds[k].name()));
          write(TBL_EVENT, 1, 0, 32'(1 << bits[k]));
          repeat (3) @(negedge clk);
          check(!irq, "write one to clear drops the interrupt");
          write(TBL_EVENT, 1, 1, 32'h00);
        end

        // The FIFO bit stays while an event waits, even across its clear, then clears
        write(TBL_EVENT, 1, 1, 32'(1 << IRQ_EVENT_FIFO));
        repeat (3) @(negedge clk);
        fork
          begin
            int low_cycles = 0;
            fork
              write(TBL_EVENT, 1, 0, 32'hFF);
              repeat (12) begin
                @(negedge clk);
                if (!irq) low_cycles++;
              end
            join
            check(low_cycles == 0, "a clear never drops a cause that is still present");
          end
        join
        write(TBL_EVENT, 1, 1, 32'h00);
        read(TBL_EVENT, 1, 0, value);
        check(value[IRQ_EVENT_FIFO], "FIFO cause stays while the FIFO holds an event");
        drain_events(count);
        write(TBL_EVENT, 1, 0, 32'hFF);
        read(TBL_EVENT, 1, 0, value);
        check(value == 32'd0, $sformatf("status clears after the pop, reads %h", value));
      end
    end

    // Causes from the miss stream, missing bursts and drops
    hot_queue = 3;
    traffic   = 1;
    repeat (50) @(negedge clk);
    settle();
    hot_queue = -1;
    read(TBL_EVENT, 1, 0, value);
    check(value[IRQ_DEADLINE_MISS], "a counted miss sets its cause");
    rx_valid[1] = 1'b1;
    rx_event[1] = '0;
    rx_event[1].kind = RX_MISSING;
    rx_event[1].onu = 8'd7;
    rx_event[1].deactivated = 1'b1;
    deactivated_model[7]++;
    @(negedge clk);
    rx_valid = '0;
    repeat (6) @(negedge clk);
    write(TBL_EVENT, 1, 0, 32'hFF);
    read(TBL_EVENT, 1, 0, value);
    check(!value[IRQ_MISSING_BURST], "a deactivated miss raises no alarm");
    write(TBL_EVENT, 1, 1, 32'(1 << IRQ_MISSING_BURST));
    rx_burst(1, 100, 0);
    rx_valid[0] = 1'b1;
    rx_event[0] = '0;
    rx_event[0].kind = RX_MISSING;
    rx_event[0].onu = 8'd9;
    active_model[9]++;
    @(negedge clk);
    rx_valid = '0;
    repeat (6) @(negedge clk);
    check(irq, "an active miss raises the interrupt");
    read(TBL_EVENT, 1, 0, value);
    check(value[IRQ_MISSING_BURST], "an active miss sets its cause");
    for (int t = 0; t < 8; t++) begin
      for (int s = 0; s < SOURCES; s++) pulse_bus(s, EVT_NONE, 0, 0, 0);
      @(negedge clk);
      clear_bus();
    end
    repeat (10) @(negedge clk);
    read(TBL_EVENT, 1, 0, value);
    check(value[IRQ_EVENT_DROP], "a drop sets its cause");

    // Requests for other tables are left to their owners
    table_req = '0;
    table_req.valid = 1'b1;
    table_req.table_id = TBL_SERVICE;
    repeat (10) begin
      @(negedge clk);
      check(!table_rsp.ack, "no answer for another table");
    end
    table_req = '0;
    @(negedge clk);

    $display("%0d events produced", produced);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * 400000);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
