// Service table and token bucket unit testbench

module tb_sla;
  import elw_pkg::*;

  localparam int unsigned CLEAR_CYCLES = NUM_QUEUES;
  localparam int unsigned COPY_CYCLES = 2 * NUM_QUEUES;
  localparam int unsigned SUM_LIMIT = 1 << CREDIT_W;
  localparam int unsigned WINDOW_WORDS = 8 * WORDS_PER_FRAME;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                            clk;
  logic                            rst_n;
  onu_entry_t                      onu_active          [NUM_ONUS];
  onu_entry_t                      onu_shadow          [NUM_ONUS];
  logic                            check_start;
  logic                            check_done;
  commit_status_e                  check_status;
  logic                            commit_swap;
  logic           [NUM_QUEUES-1:0] queue_active;
  logic                            busy;
  logic                            fixed_valid;
  logic                            fixed_ready;
  queue_t                          fixed_queue;
  len_t                            fixed_length;
  logic                            fixed_done;
  logic                            request;
  sla_req_t                        request_data;
  logic           [   BURST_W-1:0] request_carry;
  config_t                         config_shadow;
  logic                            response;
  sla_rsp_t                        response_data;
  table_req_t                      table_req;
  table_rsp_t                      table_rsp;
  event_t                          event_bus;
  logic                            single_check_done;
  commit_status_e                  single_check_status;

  // Outputs of the single build, index 0, and of the dual build, index 1
  logic                            build_check_done    [       2];
  commit_status_e                  build_check_status  [       2];
  logic           [NUM_QUEUES-1:0] build_queue_active  [       2];
  logic                            build_busy          [       2];
  logic                            build_fixed_ready   [       2];
  logic                            build_response      [       2];
  sla_rsp_t                        build_response_data [       2];
  table_rsp_t                      build_table_rsp     [       2];
  event_t                          build_event         [       2];

  // Both builds see the same stimulus, and the single build counts every policy on channel 0
  for (genvar b = 0; b < 2; b++) begin : g_build
    elw_sla #(
        .NUM_CHANNELS(b + 1)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .config_shadow_i(config_shadow),
        .onu_active_i   (onu_active),
        .onu_shadow_i   (onu_shadow),
        .check_start_i  (check_start),
        .check_done_o   (build_check_done[b]),
        .check_status_o (build_check_status[b]),
        .commit_swap_i  (commit_swap),
        .queue_active_o (build_queue_active[b]),
        .busy_o         (build_busy[b]),
        .fixed_valid_i  (fixed_valid),
        .fixed_ready_o  (build_fixed_ready[b]),
        .fixed_queue_i  (fixed_queue),
        .fixed_length_i (fixed_length),
        .fixed_done_i   (fixed_done),
        .request_i      (request),
        .request_data_i (request_data),
        .request_carry_i(request_carry),
        .response_o     (build_response[b]),
        .response_data_o(build_response_data[b]),
        .table_req_i    (table_req),
        .table_rsp_o    (build_table_rsp[b]),
        .event_o        (build_event[b])
    );
  end

  // Check the dual build in full
  assign check_done = build_check_done[1];
  assign check_status = build_check_status[1];
  assign queue_active = build_queue_active[1];
  assign busy = build_busy[1];
  assign fixed_ready = build_fixed_ready[1];
  assign response = build_response[1];
  assign response_data = build_response_data[1];
  assign table_rsp = build_table_rsp[1];
  assign event_bus = build_event[1];
  assign single_check_done = build_check_done[0];
  assign single_check_status = build_check_status[0];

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
  // Reference model, written from the Tables, Commit and Allocation sections
  // ---------------------------------------------------------------------------

  service_entry_t                  m_shadow       [NUM_QUEUES];
  service_entry_t                  m_active       [NUM_QUEUES];
  bucket_t                         m_bucket       [NUM_QUEUES];
  logic           [NUM_QUEUES-1:0] m_queue_active;
  bit                              m_first_commit;

  // Fixed periodic entries that the periodic checkers stream during a check
  typedef struct packed {
    queue_t queue;
    len_t   length;
  } fixed_item_t;

  fixed_item_t m_fixed       [$];
  int unsigned m_fixed_delay;

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_shadow[q] = '0;
      m_active[q] = '0;
      m_bucket[q] = '0;
    end
    m_queue_active = '0;
    m_first_commit = 1'b1;
  endfunction

  function automatic logic [CREDIT_W-1:0] words_to_credit(int words);
    return CREDIT_W'(words * 256);
  endfunction

  // Number of discovery windows that any 8-frame span can hold
  function automatic int windows_in_span(int period);
    if (period <= 1) return 9;
    if (period == 2) return 5;
    if (period == 3) return 4;
    if (period < 8) return 3;
    return 2;
  endfunction

  function automatic bit model_window_fail(int channels);
    longint sum[2];
    if (!config_shadow.discovery_enable) begin
      return 1'b0;
    end
    sum[0] = 0;
    sum[1] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      service_entry_t entry;
      int home;
      entry = m_shadow[q];
      home  = (channels > 1 && (entry.policy == POLICY_CH1 || entry.policy == POLICY_BOTH_CH1));
      if (entry.valid) begin
        sum[home] += longint'(entry.fixed_rate) + longint'(entry.assured_rate >> RATE_FRAC_W);
      end
    end
    for (int c = 0; c < channels; c++) begin
      if (8 * sum[c] + longint'(windows_in_span(
              int'(config_shadow.discovery_period)
          )) * longint'(config_shadow.discovery_length) > longint'(WINDOW_WORDS)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic commit_status_e model_check(int channels = 2);
    bit rate_fail;
    bit burst_fail;
    bit range_fail;
    bit seen[NUM_ONUS];
    int previous;
    rate_fail  = 1'b0;
    burst_fail = 1'b0;
    range_fail = 1'b0;
    previous   = -1;
    for (int o = 0; o < NUM_ONUS; o++) begin
      seen[o] = 1'b0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      service_entry_t entry;
      entry = m_shadow[q];
      if (entry.valid) begin
        if (longint'(entry.fixed_rate) * 256 + longint'(entry.assured_rate) >
            longint'(entry.max_rate)) begin
          rate_fail = 1'b1;
        end
        if (longint'(entry.burst_size) * 256 < longint'(entry.max_rate)) begin
          burst_fail = 1'b1;
        end
        if (previous >= 0 && int'(entry.onu) != previous && seen[entry.onu]) begin
          range_fail = 1'b1;
        end
        seen[entry.onu] = 1'b1;
        previous = int'(entry.onu);
      end
    end
    foreach (m_fixed[k]) begin
      if (m_shadow[m_fixed[k].queue].valid &&
          m_fixed[k].length > m_shadow[m_fixed[k].queue].burst_size) begin
        burst_fail = 1'b1;
      end
    end
    if (rate_fail) return COMMIT_SERVICE_RATE;
    if (burst_fail) return COMMIT_SERVICE_BURST;
    if (range_fail) return COMMIT_ONU_RANGE;
    if (model_window_fail(channels)) return COMMIT_WINDOW_CAPACITY;
    return COMMIT_OK;
  endfunction

  function automatic void model_swap();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      service_entry_t old_entry;
      old_entry   = m_active[q];
      m_active[q] = m_shadow[q];
      if (m_first_commit || m_active[q] != old_entry) begin
        m_bucket[q].credit = '0;
        m_bucket[q].allowance = '0;
        m_bucket[q].fixed_credit = words_to_credit(int'(m_active[q].burst_size));
      end
      m_queue_active[q] = m_active[q].valid && onu_active[m_active[q].onu].active;
    end
    m_first_commit = 1'b0;
  endfunction

  function automatic logic [CREDIT_W-1:0] clamp_sum(longint sum, longint cap);
    if (sum < 0) return '0;
    if (sum > cap) return CREDIT_W'(cap);
    return CREDIT_W'(sum);
  endfunction

  // The carry raises the cap of the general credit and the allowance, within the bucket width
  function automatic sla_rsp_t model_request(sla_req_t op, int carry);
    service_entry_t entry;
    bucket_t bucket;
    longint cap;
    longint fixed_cap;
    sla_rsp_t result;
    entry = m_active[op.queue];
    bucket = m_bucket[op.queue];
    fixed_cap = longint'(entry.burst_size) * 256;
    cap = (longint'(entry.burst_size) + longint'(carry)) * 256;
    if (cap > SUM_LIMIT - 1) begin
      cap = SUM_LIMIT - 1;
    end
    case (op.op)
      SLA_REFILL: begin
        if (!entry.valid) begin
          return '0;
        end
        bucket.credit = clamp_sum(
            longint'(bucket.credit) + longint'(entry.max_rate) - longint'(entry.fixed_rate) * 256,
            cap
        );
        bucket.fixed_credit =
            clamp_sum(longint'(bucket.fixed_credit) + longint'(entry.fixed_rate) * 256, fixed_cap);
        bucket.allowance =
            clamp_sum(longint'(bucket.allowance) + longint'(entry.assured_rate), cap);
      end
      SLA_DEBIT: begin
        bucket.credit = clamp_sum(
            longint'(bucket.credit) - longint'(op.general_words) * 256 +
                                  longint'(op.refund_words) * 256,
            cap
        );
        bucket.allowance = clamp_sum(
            longint'(bucket.allowance) -
                                     longint'(op.assured_words) * 256 +
                                     longint'(op.refund_words) * 256,
            cap
        );
        bucket.fixed_credit = clamp_sum(
            longint'(bucket.fixed_credit) - longint'(op.fixed_words) * 256, SUM_LIMIT - 1);
      end
      default: begin
      end
    endcase
    m_bucket[op.queue] = bucket;
    result.entry = entry;
    result.credit = bucket.credit[CREDIT_W-1:RATE_FRAC_W];
    result.allowance = bucket.allowance[CREDIT_W-1:RATE_FRAC_W];
    result.fixed_credit = bucket.fixed_credit[CREDIT_W-1:RATE_FRAC_W];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  bit       response_pending          [SLA_LATENCY];
  sla_rsp_t response_expected         [SLA_LATENCY];
  queue_t   last_request_queue;
  bit       last_request_valid = 1'b0;

  // Predict every response when its request is sampled
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < SLA_LATENCY; k++) begin
        response_pending[k] = 1'b0;
      end
      last_request_valid = 1'b0;
    end else begin
      if (response_pending[SLA_LATENCY-1]) begin
        check(response, "response exactly SLA_LATENCY cycles after the request");
        check(response_data == response_expected[SLA_LATENCY-1], $sformatf(
              "queue %0d response credit %0d allowance %0d fixed %0d, expected %0d %0d %0d",
              response_data.entry.onu,
              response_data.credit,
              response_data.allowance,
              response_data.fixed_credit,
              response_expected[SLA_LATENCY-1].credit,
              response_expected[SLA_LATENCY-1].allowance,
              response_expected[SLA_LATENCY-1].fixed_credit
              ));
      end else if (response) begin
        check(1'b0, "response without a request");
      end
      for (int k = SLA_LATENCY - 1; k > 0; k--) begin
        response_pending[k]  = response_pending[k-1];
        response_expected[k] = response_expected[k-1];
      end
      response_pending[0] = request;
      if (request) begin
        if (last_request_valid && request_data.queue == last_request_queue) begin
          check(1'b0, "stimulus sent one queue in consecutive cycles");
        end
        if (busy) begin
          check(1'b0, "stimulus sent a request while busy");
        end
        response_expected[0] = model_request(request_data, int'(request_carry));
      end
      last_request_valid = request;
      last_request_queue = request_data.queue;
      if (event_bus.valid) begin
        check(1'b0, "event raised");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (busy && guard < 10_000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 10_000, "busy drops");
  endtask

  task automatic table_access(bit write, int index, int word, logic [31:0] wdata,
                              output logic [31:0] rdata, output int unsigned wait_cycles);
    table_req.valid <= 1'b1;
    table_req.write <= write;
    table_req.table_id <= TBL_SERVICE;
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
    check(wait_cycles < 5000, "service access acknowledged");
    @(posedge clk);
    check(!table_rsp.ack, "table ack is one pulse");
  endtask

  task automatic host_write(int index, int word, logic [31:0] value);
    logic [31:0] unused;
    int unsigned wait_cycles;
    table_access(1'b1, index, word, value, unused, wait_cycles);
    m_shadow[index][32*word+:32] = value;
  endtask

  task automatic host_write_entry(int index, service_entry_t entry);
    for (int word = 0; word < 4; word++) begin
      host_write(index, word, entry[32*word+:32]);
    end
  endtask

  task automatic host_check_entry(int index);
    logic [31:0] value;
    int unsigned wait_cycles;
    for (int word = 0; word < 4; word++) begin
      table_access(1'b0, index, word, '0, value, wait_cycles);
      check(value == m_shadow[index][32*word+:32], $sformatf(
            "service %0d word %0d is %0h, expected %0h",
            index,
            word,
            value,
            m_shadow[index][32*word+:32]
            ));
    end
  endtask

  // Stream the fixed entries as a periodic checker does, with random gaps
  task automatic stream_fixed();
    cycles(m_fixed_delay);
    foreach (m_fixed[k]) begin
      int unsigned gap;
      gap = $urandom_range(3);
      if (gap != 0) begin
        fixed_valid <= 1'b0;
        cycles(gap);
      end
      fixed_valid  <= 1'b1;
      fixed_queue  <= m_fixed[k].queue;
      fixed_length <= m_fixed[k].length;
      do begin
        @(negedge clk);
      end while (!fixed_ready);
      @(posedge clk);
    end
    fixed_valid <= 1'b0;
    fixed_done  <= 1'b1;
  endtask

  // Run the commit check as the register block does, then swap on success
  task automatic commit(output commit_status_e status, input bit swap);
    int unsigned guard;
    commit_status_e expected;
    expected = model_check();
    check_start <= 1'b1;
    fixed_done  <= 1'b0;
    @(posedge clk);
    check_start <= 1'b0;
    fork
      stream_fixed();
    join_none
    @(posedge clk);
    check(!check_done, "check_done low in the cycle after the start");
    guard = 0;
    while (!check_done && guard < 10_000) begin
      @(posedge clk);
      guard++;
    end
    status = check_status;
    check(fixed_done && !fixed_valid, "check done after the last fixed entry");
    check(status == expected, $sformatf(
          "check status %s, expected %s", status.name(), expected.name()));
    check(single_check_done && single_check_status == model_check(1), $sformatf(
          "single build check status %s, expected %s",
          single_check_status.name(),
          model_check(
              1
          ).name()
          ));
    cycles(3);
    check(check_done && check_status == status, "check result held");
    if (swap && status == COMMIT_OK) begin
      commit_swap <= 1'b1;
      @(posedge clk);
      commit_swap <= 1'b0;
      model_swap();
      @(posedge clk);
      check(busy, "busy after the swap");
      wait_idle();
      check(queue_active == m_queue_active, "queue_active recomputed");
    end
  endtask

  task automatic commit_ok();
    commit_status_e status;
    commit(status, 1'b1);
  endtask

  // Issue bucket requests in back-to-back cycles, then let the responses land
  // Drive one request for the next cycle, leaving it to the caller to stop
  task automatic send_request(sla_req_t op);
    request <= 1'b1;
    request_data <= op;
    @(posedge clk);
  endtask

  task automatic flush_requests();
    request <= 1'b0;
    cycles(SLA_LATENCY + 1);
  endtask

  function automatic sla_req_t make_request(sla_op_e op, queue_t q);
    sla_req_t item;
    item = '0;
    item.op = op;
    item.queue = q;
    return item;
  endfunction

  // Build a debit that keeps the credit invariant of the allocator
  function automatic sla_req_t random_debit(queue_t q);
    sla_req_t item;
    int credit_words;
    item = make_request(SLA_DEBIT, q);
    credit_words = int'(m_bucket[q].credit[CREDIT_W-1:RATE_FRAC_W]);
    item.refund_words = ($urandom_range(3) == 0) ? (LEN_W + 1)'($urandom_range(3000)) : '0;
    if (m_active[q].tier == TIER_FRONTHAUL && item.refund_words != '0) begin
      item.general_words = (LEN_W + 1)'($urandom_range(6000));
    end else begin
      item.general_words = (LEN_W + 1)'($urandom_range(credit_words));
    end
    item.assured_words = (LEN_W + 1)'($urandom_range(3000));
    item.fixed_words   = (LEN_W + 1)'($urandom_range(3000));
    return item;
  endfunction

  function automatic service_entry_t random_entry(int onu, bit valid);
    service_entry_t entry;
    int unsigned fixed;
    int unsigned assured;
    int unsigned maximum;
    entry = '0;
    entry.valid = valid;
    entry.onu = onu_t'(onu);
    entry.tier = tier_e'($urandom_range(3));
    entry.policy = channel_policy_e'($urandom_range(3));
    entry.weight = 8'($urandom_range(255));
    fixed = $urandom_range(40);
    assured = $urandom_range(60 * 256);
    maximum = fixed * 256 + assured + $urandom_range(300 * 256);
    entry.fixed_rate = RATE_INT_W'(fixed);
    entry.assured_rate = RATE_W'(assured);
    entry.max_rate = RATE_W'(maximum);
    entry.burst_size = BURST_W'((maximum + 255) / 256 + $urandom_range(200));
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_clear();
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test reset_clear: service read in the first cycle after reset");
    rst_n <= 1'b0;
    cycles(2);
    model_reset();
    rst_n <= 1'b1;
    table_access(1'b0, 5, 2, '0, value, wait_cycles);
    check(value == 0, "service entry reads zero after reset");
    check(wait_cycles >= CLEAR_CYCLES, $sformatf("service read waited %0d cycles", wait_cycles));
    check(!busy, "busy low after the clear");
    check(queue_active == '0, "no queue active after reset");
    check(check_done && check_status == COMMIT_OK, "check idle after reset");
    $display("  service read acknowledged after %0d cycles", wait_cycles);
  endtask

  task automatic test_host_access();
    service_entry_t entry;
    $display("test host_access: word writes merge into the shadow entry");
    for (int k = 0; k < 40; k++) begin
      int index;
      index = $urandom_range(NUM_QUEUES - 1);
      entry = random_entry($urandom_range(NUM_ONUS - 1), 1'($urandom_range(1)));
      host_write_entry(index, entry);
      host_write(index, $urandom_range(3), $urandom);
      host_check_entry(index);
    end

    // Send a read and write to the active bank to show the shadow is apart
    for (int q = 0; q < 4; q++) begin
      send_request(make_request(SLA_READ, 10'(q)));
    end
    flush_requests();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_shadow[q] = '0;
      host_write_entry(q, '0);
    end
  endtask

  // Fill the shadow with one passing table of contiguous ONU ranges
  task automatic load_table();
    int onu;
    onu = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if ($urandom_range(4) == 0 && onu < NUM_ONUS - 1) begin
        onu++;
      end
      host_write_entry(q, random_entry(onu, ($urandom_range(4) != 0)));
    end
  endtask

  task automatic test_checks();
    commit_status_e status;
    service_entry_t saved[3];
    service_entry_t entry;
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test checks: rate, burst and ONU range");
    for (int o = 0; o < NUM_ONUS; o++) begin
      onu_active[o].active   = 1'($urandom_range(3) != 0);
      onu_active[o].channels = 2'($urandom_range(3));
      onu_active[o].profile  = 2'($urandom_range(3));
    end
    load_table();
    commit(status, 1'b0);
    check(status == COMMIT_OK, "generated table passes");
    for (int k = 0; k < 3; k++) begin
      saved[k] = m_shadow[100+k];
    end

    // Fail the rate check by one fraction unit, then meet the maximum exactly
    entry = saved[0];
    entry.valid = 1'b1;
    entry.max_rate = RATE_W'(entry.fixed_rate * 256 + entry.assured_rate - 1);
    host_write_entry(100, entry);
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_RATE, "fixed plus assured over the maximum fails");
    entry.max_rate = RATE_W'(entry.fixed_rate * 256 + entry.assured_rate);
    host_write_entry(100, entry);
    commit(status, 1'b0);
    check(status == COMMIT_OK, "fixed plus assured at the maximum passes");

    // Fail the burst check by one fraction unit, then meet it exactly
    entry = saved[1];
    entry.valid = 1'b1;
    entry.fixed_rate = '0;
    entry.assured_rate = '0;
    entry.burst_size = 16'd100;
    entry.max_rate = RATE_W'(100 * 256 + 1);
    host_write_entry(101, entry);
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_BURST, "burst under one frame of the maximum fails");
    entry.max_rate = RATE_W'(100 * 256);
    host_write_entry(101, entry);
    commit(status, 1'b0);
    check(status == COMMIT_OK, "burst of exactly one frame passes");

    // Fail both and expect the rate code, which comes first in the table
    entry.max_rate = RATE_W'(100 * 256 + 1);
    host_write_entry(101, entry);
    entry = saved[2];
    entry.valid = 1'b1;
    entry.max_rate = RATE_W'(entry.fixed_rate * 256 + entry.assured_rate - 1);
    host_write_entry(102, entry);
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_RATE, "rate reported before burst");
    for (int k = 0; k < 3; k++) begin
      host_write_entry(100 + k, saved[k]);
    end

    // Leave an unused entry inside one ONU range
    entry = m_shadow[500];
    entry.valid = 1'b1;
    host_write_entry(500, entry);
    entry.valid = 1'b0;
    entry.onu   = 8'd255;
    host_write_entry(501, entry);
    entry = m_shadow[502];
    entry.valid = 1'b1;
    entry.onu = m_shadow[500].onu;
    host_write_entry(502, entry);
    commit(status, 1'b0);
    check(status == COMMIT_OK, "an unused entry inside a range passes");

    // Bring an earlier ONU back after other ONUs
    saved[0] = m_shadow[700];
    entry = m_shadow[700];
    entry.valid = 1'b1;
    entry.onu = m_shadow[300].onu;
    host_write_entry(700, entry);
    commit(status, 1'b0);
    check(status == COMMIT_ONU_RANGE, "an ONU seen again after another ONU fails");
    host_write_entry(700, saved[0]);

    // Hold a host access while the check runs
    check_start <= 1'b1;
    @(posedge clk);
    check_start <= 1'b0;
    @(posedge clk);
    table_access(1'b0, 7, 1, '0, value, wait_cycles);
    check(wait_cycles >= NUM_QUEUES - 2, $sformatf(
          "host read waited %0d cycles for the check", wait_cycles));
    check(value == m_shadow[7][63:32], "host read after the check");
    check(check_done && check_status == model_check(), "check status with a waiting host read");
  endtask

  task automatic test_swap();
    commit_status_e status;
    logic [31:0] value;
    int unsigned wait_cycles;
    int unsigned sweep;
    $display("test swap: copy-back, active queues and first bucket initialization");
    commit(status, 1'b0);
    check(status == COMMIT_OK, "table to commit passes");
    commit_swap <= 1'b1;
    @(posedge clk);
    commit_swap <= 1'b0;
    model_swap();

    // Read the shadow during the copy, which must wait for it
    table_access(1'b0, 1000, 3, '0, value, wait_cycles);
    check(wait_cycles >= COPY_CYCLES, $sformatf(
          "host read waited %0d cycles for the copy", wait_cycles));
    check(value == m_active[1000][127:96], "new shadow holds the committed entry");
    sweep = wait_cycles;
    check(!busy, "busy low after the copy");
    check(queue_active == m_queue_active, "queue_active follows entry and ONU");
    $display("  copy sweep and host read took %0d cycles", sweep);

    // Read every bucket after the first commit
    for (int q = 0; q < NUM_QUEUES; q += 2) begin
      send_request(make_request(SLA_READ, 10'(q)));
      send_request(make_request(SLA_READ, 10'(q + 1)));
    end
    flush_requests();
    check(m_bucket[3].fixed_credit == words_to_credit(int'(m_active[3].burst_size)),
          "model fixed credit starts at the burst size");

    // Write the shadow after the commit and show the active entry unchanged
    host_write(3, 0, 32'h00AB_CDEF);
    send_request(make_request(SLA_READ, 10'd3));
    flush_requests();
    host_check_entry(3);
    host_write_entry(3, m_active[3]);
  endtask

  // Read one bucket and return the response seen SLA_LATENCY cycles later
  task automatic read_bucket(queue_t q, output sla_rsp_t value);
    send_request(make_request(SLA_READ, q));
    request <= 1'b0;
    cycles(SLA_LATENCY - 1);
    @(negedge clk);
    value = response_data;
    @(posedge clk);
  endtask

  task automatic test_bucket_init();
    commit_status_e status;
    service_entry_t changed;
    sla_rsp_t kept[16];
    sla_rsp_t after;
    $display("test bucket_init: only changed entries restart their buckets");
    for (int round = 0; round < 3; round++) begin
      for (int q = 0; q < 64; q += 2) begin
        send_request(make_request(SLA_REFILL, 10'(q)));
        send_request(make_request(SLA_REFILL, 10'(q + 1)));
      end
    end
    flush_requests();
    for (int q = 0; q < 16; q++) begin
      read_bucket(10'(q), kept[q]);
    end
    changed = m_shadow[10];
    changed.valid = 1'b1;
    changed.weight = changed.weight + 1'b1;
    host_write_entry(10, changed);
    changed = m_shadow[11];
    changed.valid = !changed.valid;
    host_write_entry(11, changed);
    onu_active[m_shadow[12].onu].active = !onu_active[m_shadow[12].onu].active;
    commit(status, 1'b1);
    check(status == COMMIT_OK, "changed table passes");
    for (int q = 0; q < 16; q++) begin
      read_bucket(10'(q), after);
      if (q == 10 || q == 11) begin
        check(
            after.credit == 0 && after.allowance == 0 &&
              after.fixed_credit == m_active[q].burst_size,
            $sformatf("changed queue %0d restarted its bucket", q));
      end else begin
        check(
            after.credit == kept[q].credit && after.allowance == kept[q].allowance &&
              after.fixed_credit == kept[q].fixed_credit,
            $sformatf("unchanged queue %0d kept its bucket", q));
      end
    end
    check(queue_active == m_queue_active, "queue_active follows the ONU change");
  endtask

  // Random refill, debit and read sequences with forwarding at distance two
  task automatic test_random_buckets(int unsigned count);
    queue_t previous;
    $display("test random_buckets: refill, debit and read against the model");
    previous = '0;
    for (int k = 0; k < count; k++) begin
      queue_t q;
      int unsigned pick;
      do begin
        q = ($urandom_range(3) == 0) ? 10'($urandom_range(NUM_QUEUES - 1)) : 10'($urandom_range(7));
      end while (k != 0 && q == previous);
      previous = q;
      pick = $urandom_range(99);
      if (pick < 45) begin
        request_data <= make_request(SLA_REFILL, q);
      end else if (pick < 90) begin
        request_data <= random_debit(q);
      end else begin
        request_data <= make_request(SLA_READ, q);
      end
      case ($urandom_range(
          19
      ))
        0: request_carry <= '1;
        1, 2, 3, 4, 5: request_carry <= BURST_W'($urandom_range(3000));
        default: request_carry <= '0;
      endcase
      request <= ($urandom_range(9) != 0);
      @(posedge clk);
      if (!request) begin
        previous = '1;
      end
    end
    request_carry <= '0;
    flush_requests();
  endtask

  // Write one valid entry of the given rates in words and commit it
  task automatic commit_entry(queue_t q, tier_e tier, int fixed, int assured, int maximum,
                              int burst);
    service_entry_t entry;
    entry = m_shadow[q];
    entry.valid = 1'b1;
    entry.tier = tier;
    entry.fixed_rate = RATE_INT_W'(fixed);
    entry.assured_rate = RATE_W'(assured * 256);
    entry.max_rate = RATE_W'(maximum * 256);
    entry.burst_size = BURST_W'(burst);
    host_write_entry(q, entry);
    commit_ok();
  endtask

  // Refill one queue with a carry, interleaved with reads of the next queue, then read it
  task automatic refill_and_read(queue_t q, int count, logic [BURST_W-1:0] carry,
                                 output sla_rsp_t value);
    request_carry <= carry;
    for (int k = 0; k < count; k++) begin
      send_request(make_request(SLA_REFILL, q));
      send_request(make_request(SLA_READ, q + 1'b1));
    end
    request_carry <= '0;
    flush_requests();
    read_bucket(q, value);
  endtask

  function automatic void check_bucket(sla_rsp_t value, int credit, int allowance, int fixed,
                                       string what);
    check(value.credit == credit && value.allowance == allowance && value.fixed_credit == fixed,
          $sformatf(
          "%s: got %0d %0d %0d, expected %0d %0d %0d",
          what,
          value.credit,
          value.allowance,
          value.fixed_credit,
          credit,
          allowance,
          fixed
          ));
  endfunction

  task automatic test_caps_floors();
    sla_req_t item;
    sla_rsp_t value;
    $display("test caps_floors: caps at the burst size and floors at zero");
    commit_entry(10'd600, TIER_FRONTHAUL, 10, 5, 50, 50);
    refill_and_read(10'd600, 12, '0, value);
    check_bucket(value, 50, 50, 50, "refills capped at 50 words");

    // Take more than the bucket holds, with a refund so the invariant allows it
    item = make_request(SLA_DEBIT, 10'd600);
    item.general_words = 17'h1FFFF;
    item.refund_words = 17'd1;
    item.assured_words = 17'h1FFFF;
    item.fixed_words = 17'h1FFFF;
    send_request(item);
    flush_requests();
    read_bucket(10'd600, value);
    check(value.credit == 0 && value.allowance == 0 && value.fixed_credit == 0,
          "debit floored at zero");

    // Refund more than the cap
    item = make_request(SLA_DEBIT, 10'd600);
    item.refund_words = 17'h1FFFF;
    send_request(item);
    flush_requests();
    read_bucket(10'd600, value);
    check(value.credit == 50 && value.allowance == 50 && value.fixed_credit == 0,
          "refund capped at 50 words");

    // Debit exactly the credit held
    item = make_request(SLA_DEBIT, 10'd600);
    item.general_words = 17'd50;
    item.assured_words = 17'd20;
    send_request(item);
    flush_requests();
    read_bucket(10'd600, value);
    check(value.credit == 0 && value.allowance == 30, "debit of the whole credit");
  endtask

  // Raise the cap of one queue by a carry, let it end, and saturate it at the bucket width
  task automatic test_carry_cap();
    sla_req_t item;
    sla_rsp_t value;
    $display("test carry_cap: credit and allowance capped at the burst size plus the carry");
    commit_entry(10'd610, TIER_NON_ASSURED, 10, 20, 40, 50);

    // Refill with a carry of 30 words until every part stops at its cap
    refill_and_read(10'd610, 10, 16'd30, value);
    check_bucket(value, 80, 80, 50, "refills with a carry of 30");

    // Keep the raised cap through a refunding debit while the carry lasts
    item = make_request(SLA_DEBIT, 10'd610);
    item.general_words = 17'd10;
    item.assured_words = 17'd10;
    item.refund_words = 17'd5;
    request_carry <= 16'd30;
    send_request(item);
    request_carry <= '0;
    flush_requests();
    read_bucket(10'd610, value);
    check_bucket(value, 75, 75, 50, "debit with the carry");

    // Refill once without a carry, which brings both back to the burst size
    refill_and_read(10'd610, 1, '0, value);
    check_bucket(value, 50, 50, 50, "refill after the carry ended");

    // Saturate the cap at the bucket width with the largest burst and carry
    commit_entry(10'd610, TIER_NON_ASSURED, 0, 65535, 65535, 65535);
    refill_and_read(10'd610, 3, '1, value);
    check_bucket(value, 65535, 65535, 65535, "refills with the largest carry");
    check(m_bucket[610].allowance == 24'hFFFFFF, "model allowance saturates at the bucket width");
  endtask

  // Write the five window test entries of ONU 0, all other entries invalid
  task automatic window_entries(int home0, int home1, int fraction);
    service_entry_t entry;
    channel_policy_e policy[4];
    int words[4];
    policy = '{POLICY_CH0, POLICY_BOTH_CH0, POLICY_CH1, POLICY_BOTH_CH1};
    words  = '{home0 / 2, home0 - home0 / 2, home1 / 2, home1 - home1 / 2};
    for (int k = 0; k < 4; k++) begin
      entry = '0;
      entry.valid = 1'b1;
      entry.tier = TIER_NON_ASSURED;
      entry.policy = policy[k];
      if (k % 2 == 0) begin
        entry.fixed_rate = RATE_INT_W'(words[k]);
        entry.max_rate   = RATE_W'(words[k] * 256);
      end else begin
        entry.assured_rate = RATE_W'(words[k] * 256 + fraction);
        entry.max_rate = RATE_W'(words[k] * 256 + fraction);
      end
      entry.burst_size = BURST_W'((int'(entry.max_rate) + 255) / 256);
      if (m_shadow[k] != entry) begin
        host_write_entry(k, entry);
      end
    end
  endtask

  // Commit and compare both builds with the status the specification gives
  task automatic window_commit(commit_status_e dual, commit_status_e single, string what);
    commit_status_e status;
    commit(status, 1'b0);
    check(status == dual, $sformatf("dual build: %s gives %s", what, status.name()));
    check(single_check_status == single, $sformatf(
          "single build: %s gives %s", what, single_check_status.name()));
  endtask

  task automatic window_discovery(bit enable, int period, int length);
    config_shadow.discovery_enable = enable;
    config_shadow.discovery_period = 8'(period);
    config_shadow.discovery_length = window_len_t'(length);
  endtask

  typedef struct {
    bit enable;
    int period;
    int length;
    int home0;
    int home1;
    int fraction;
    commit_status_e dual;
    commit_status_e single;
    string what;
  } window_case_t;

  window_case_t window_cases[$];

  function automatic void window_case(bit enable, int period, int length, int home0, int home1,
                                      int fraction, commit_status_e dual, commit_status_e single,
                                      string what);
    window_case_t item;
    item = '{enable, period, length, home0, home1, fraction, dual, single, what};
    window_cases.push_back(item);
  endfunction

  // List the cases with the status the specification gives for each build
  function automatic void window_boundaries();
    commit_status_e full;
    full = COMMIT_WINDOW_CAPACITY;
    window_cases.delete();

    // Periods 1 and 0 hold 9 windows of 1 word, so 8 * 48598 + 9 passes and one word more fails
    window_case(1, 1, 1, 48598, 0, 255, COMMIT_OK, COMMIT_OK, "period 1 at 388793 words");
    window_case(1, 1, 1, 48599, 0, 0, full, full, "period 1 at 388801 words");
    window_case(1, 0, 1, 48599, 0, 0, full, full, "period 0 at 388801 words");
    window_case(0, 1, 1, 48599, 0, 0, COMMIT_OK, COMMIT_OK, "discovery disabled");

    // Home channel 1 on its own, and both channels together in the single build
    window_case(1, 1, 1, 0, 48599, 0, full, full, "channel 1 at 388801 words");
    window_case(1, 1, 1, 30000, 30000, 0, COMMIT_OK, full, "30000 words on each channel");

    // Periods 2, 3, 4 to 7 and 8 or more hold 5, 4, 3 and 2 windows of 1000 words
    window_case(1, 2, 1000, 47975, 0, 0, COMMIT_OK, COMMIT_OK, "period 2 at 388800 words");
    window_case(1, 2, 1000, 47976, 0, 0, full, full, "period 2 at 388808 words");
    window_case(1, 3, 1000, 0, 48100, 0, COMMIT_OK, COMMIT_OK, "period 3 at 388800 words");
    window_case(1, 3, 1000, 0, 48101, 0, full, full, "period 3 at 388808 words");
    window_case(1, 4, 1000, 48225, 0, 0, COMMIT_OK, COMMIT_OK, "period 4 at 388800 words");
    window_case(1, 7, 1000, 48226, 0, 0, full, full, "period 7 at 388808 words");
    window_case(1, 8, 1000, 48350, 0, 0, COMMIT_OK, COMMIT_OK, "period 8 at 388800 words");
    window_case(1, 255, 1000, 48351, 0, 0, full, full, "period 255 at 388808 words");

    // The longest window refuses an empty table
    window_case(1, 1, (1 << WINDOW_LEN_W) - 1, 0, 0, 0, full, full, "the longest window");
  endfunction

  task automatic test_window_capacity();
    service_entry_t entry;
    $display("test window_capacity: assured words of 8 frames beside the discovery windows");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (m_shadow[q] != '0) begin
        host_write_entry(q, '0);
      end
    end

    // Run the boundary cases, each a word under or over the limit
    window_boundaries();
    foreach (window_cases[k]) begin
      window_discovery(window_cases[k].enable, window_cases[k].period, window_cases[k].length);
      window_entries(window_cases[k].home0, window_cases[k].home1, window_cases[k].fraction);
      window_commit(window_cases[k].dual, window_cases[k].single, window_cases[k].what);
    end

    // Count nothing of an invalid entry
    window_discovery(1'b1, 8, 1000);
    entry = '0;
    entry.fixed_rate = 16'd60000;
    entry.max_rate = RATE_W'(60000 * 256);
    entry.burst_size = 16'd60000;
    host_write_entry(10, entry);
    window_commit(COMMIT_OK, COMMIT_OK, "an invalid entry of 60000 words");

    // Report the rate and range checks ahead of the window check
    window_entries(48351, 0, 0);
    entry.valid = 1'b1;
    entry.max_rate = RATE_W'(59999 * 256);
    host_write_entry(10, entry);
    window_commit(COMMIT_SERVICE_RATE, COMMIT_SERVICE_RATE, "a rate failure beside the window");
    entry.max_rate = RATE_W'(60000 * 256);
    entry.onu = 8'd1;
    host_write_entry(10, entry);
    entry = '0;
    entry.valid = 1'b1;
    host_write_entry(11, entry);
    window_commit(COMMIT_ONU_RANGE, COMMIT_ONU_RANGE, "a range failure beside the window");

    // Leave the table empty and discovery disabled for the tests that follow
    for (int q = 0; q < 12; q++) begin
      host_write_entry(q, '0);
    end
    window_discovery(1'b0, 0, 0);
  endtask

  task automatic test_invalid_refill();
    int unused;
    $display("test invalid_refill: unused entries are not refilled");
    unused = -1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!m_active[q].valid && unused < 0) begin
        unused = q;
      end
    end
    check(unused >= 0, "an unused entry exists");
    for (int k = 0; k < 8; k++) begin
      send_request(make_request(SLA_REFILL, 10'(unused)));
      send_request(make_request(SLA_READ, 10'((unused + 1) % NUM_QUEUES)));
    end
    send_request(make_request(SLA_READ, 10'(unused)));
    flush_requests();
  endtask

  task automatic test_fixed_lengths();
    commit_status_e status;
    service_entry_t entry;
    $display("test fixed_lengths: burst size against the fixed periodic entries of its queue");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      host_write_entry(q, '0);
    end
    entry = '0;
    entry.valid = 1'b1;
    entry.onu = 8'd7;
    entry.burst_size = 16'd300;
    entry.max_rate = RATE_W'(200 * 256);
    host_write_entry(500, entry);
    host_write_entry(501, entry);
    entry.valid = 1'b0;
    host_write_entry(502, entry);

    // Fail by one word, then pass at exactly the burst size
    m_fixed = '{'{queue: 10'd500, length: 16'd301}};
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_BURST, "fixed entry one word over the burst fails");
    m_fixed = '{'{queue: 10'd500, length: 16'd300}};
    commit(status, 1'b0);
    check(status == COMMIT_OK, "fixed entry of exactly the burst passes");

    // Fail on the longest of several entries, late in the stream and after the sweep
    m_fixed = '{
        '{queue: 10'd501, length: 16'd12},
        '{queue: 10'd502, length: 16'd4000},
        '{queue: 10'd900, length: 16'd4000},
        '{queue: 10'd500, length: 16'd300},
        '{queue: 10'd501, length: 16'd301}
    };
    m_fixed_delay = 1500;
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_BURST, "longest entry after the sweep fails");
    m_fixed.pop_back();
    commit(status, 1'b0);
    check(status == COMMIT_OK, "entries of invalid queues and within the burst pass");

    // Let the rate check win over the burst check
    entry.valid = 1'b1;
    entry.fixed_rate = 16'd201;
    host_write_entry(502, entry);
    m_fixed_delay = 0;
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_RATE, "rate reported before a fixed entry over the burst");

    // Stream an entry in every few cycles of the sweep
    m_fixed.delete();
    for (int k = 0; k < 256; k++) begin
      m_fixed.push_back('{queue: 10'($urandom_range(499)), length: 16'($urandom_range(9000))});
    end
    m_fixed.push_back('{queue: 10'd501, length: 16'd300});
    entry.fixed_rate = '0;
    host_write_entry(502, entry);
    commit(status, 1'b0);
    check(status == COMMIT_OK, "256 entries interleaved with the sweep pass");
    m_fixed.push_back('{queue: 10'd502, length: 16'd301});
    commit(status, 1'b0);
    check(status == COMMIT_SERVICE_BURST, "last of 258 entries fails");
    m_fixed.delete();
  endtask

  task automatic test_reset_traffic();
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test reset_traffic: reset during requests and a read in the first cycle after");
    fork
      test_random_buckets(200);
      begin
        cycles(150);
        rst_n <= 1'b0;
      end
    join
    cycles(2);
    model_reset();
    rst_n <= 1'b1;
    table_access(1'b0, 1000, 3, '0, value, wait_cycles);
    check(value == 0, "service table cleared by reset");
    check(queue_active == '0, "queue_active cleared by reset");
    load_table();
    commit_ok();
    test_random_buckets(3000);
  endtask

  // Refill two queues in alternate cycles, so every bucket read after the first is forwarded
  task automatic test_forward_fraction();
    service_entry_t entry;
    sla_rsp_t value;
    $display("test forward_fraction: an allowance of 1/256 word per refill, forwarded every time");
    rst_n <= 1'b0;
    cycles(2);
    model_reset();
    rst_n <= 1'b1;
    cycles(1);
    wait_idle();

    // Give queues 0 and 1 of ONU 0 an assured rate of 1/256 word and a one-word cap
    entry = '0;
    entry.valid = 1'b1;
    entry.tier = TIER_NON_ASSURED;
    entry.assured_rate = RATE_W'(1);
    entry.max_rate = RATE_W'(256);
    entry.burst_size = BURST_W'(1);
    for (int q = 0; q < 2; q++) begin
      host_write_entry(q, entry);
    end
    commit_ok();

    // Refill each queue 255 times, leaving 255/256 word
    repeat (255) begin
      for (int q = 0; q < 2; q++) begin
        send_request(make_request(SLA_REFILL, 10'(q)));
      end
    end
    flush_requests();
    for (int q = 0; q < 2; q++) begin
      read_bucket(10'(q), value);
      check(value.allowance == 0 && value.credit == 1 && value.fixed_credit == 1, $sformatf(
            "queue %0d after 255 refills holds allowance %0d credit %0d fixed %0d, expected 0 1 1",
            q,
            value.allowance,
            value.credit,
            value.fixed_credit
            ));
    end

    // Read back to back, then refill once more to reach one whole word
    for (int k = 0; k < 4; k++) begin
      send_request(make_request(SLA_READ, 10'd0));
      send_request(make_request(SLA_READ, 10'd1));
    end
    send_request(make_request(SLA_REFILL, 10'd0));
    send_request(make_request(SLA_REFILL, 10'd1));
    flush_requests();
    for (int q = 0; q < 2; q++) begin
      read_bucket(10'(q), value);
      check(value.allowance == 1, $sformatf(
            "queue %0d after 256 refills of 1/256 word holds allowance %0d, expected 1",
            q,
            value.allowance
            ));
    end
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
    $display("tb_sla: seed %0d", seed);

    rst_n = 1'b0;
    for (int o = 0; o < NUM_ONUS; o++) begin
      onu_active[o] = '0;
      onu_shadow[o] = '0;
    end
    check_start = 1'b0;
    fixed_valid = 1'b0;
    fixed_queue = '0;
    fixed_length = '0;
    fixed_done = 1'b1;
    m_fixed_delay = 0;
    commit_swap = 1'b0;
    request = 1'b0;
    request_data = '0;
    request_carry = '0;
    config_shadow = '0;
    table_req = '0;
    model_reset();
    cycles(3);

    test_reset_clear();
    test_host_access();
    test_fixed_lengths();
    test_checks();
    test_swap();
    test_bucket_init();
    test_random_buckets(5000);
    test_caps_floors();
    test_carry_cap();
    test_invalid_refill();
    test_window_capacity();
    load_table();
    commit_ok();
    test_random_buckets(5000);
    test_reset_traffic();
    test_forward_fraction();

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
