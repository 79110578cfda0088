// Service table and token bucket unit testbench

module tb_sla;
  import elw_pkg::*;

  localparam int unsigned CLEAR_CYCLES = NUM_QUEUES;
  localparam int unsigned COPY_CYCLES = 2 * NUM_QUEUES;
  localparam int unsigned SUM_LIMIT = 1 << CREDIT_W;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                 clk;
  logic                                 rst_n;
  onu_entry_t                           onu_active            [    NUM_ONUS];
  onu_entry_t                           onu_shadow            [    NUM_ONUS];
  logic                                 check_start;
  logic                                 check_done;
  commit_status_e                       check_status;
  logic                                 commit_swap;
  logic                                 timeline_restart;
  logic           [NUM_QUEUES-1:0]      queue_active;
  logic                                 busy;
  logic                                 fixed_valid;
  logic                                 fixed_ready;
  queue_t                               fixed_queue;
  len_t                                 fixed_length;
  logic                                 fixed_done;
  logic                                 request;
  sla_req_t                             request_data;
  logic           [           7:0]      periodic_used         [           2];
  logic           [           1:0]      build_interval_log2   [           2];
  config_t                              config_shadow;
  profile_entry_t                       profile_shadow        [NUM_PROFILES];
  logic           [ RESERVE_W-1:0]      periodic_reserve      [           2];
  logic           [           1:0]      periodic_done;
  logic                                 response;
  sla_rsp_t                             response_data;
  table_req_t                           table_req;
  table_rsp_t                           table_rsp;
  event_t                               event_bus;
  logic                                 single_check_done;
  commit_status_e                       single_check_status;

  // Outputs of the single build, index 0, and of the dual build, index 1
  logic                                 build_check_done      [           2];
  commit_status_e                       build_check_status    [           2];
  logic           [NUM_QUEUES-1:0]      build_queue_active    [           2];
  logic                                 build_busy            [           2];
  logic                                 build_fixed_ready     [           2];
  logic                                 build_response        [           2];
  sla_rsp_t                             build_response_data   [           2];
  table_rsp_t                           build_table_rsp       [           2];
  event_t                               build_event           [           2];
  logic           [  NUM_ONUS-1:0][3:0] build_assured_phases  [           2];
  int                                   assured_onus_seen = 0;

  // Both builds see the same stimulus, and the single build counts every policy on channel 0
  for (genvar b = 0; b < 2; b++) begin : g_build
    logic [7:0] used_ports[b+1];
    logic [RESERVE_W-1:0] reserve_ports[b+1];

    always_comb begin
      for (int c = 0; c <= b; c++) begin
        used_ports[c] = periodic_used[c];
        reserve_ports[c] = periodic_reserve[c];
      end
    end

    elw_sla #(
        .NUM_CHANNELS(b + 1)
    ) u_dut (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .config_shadow_i   (config_shadow),
        .profile_shadow_i  (profile_shadow),
        .onu_active_i      (onu_active),
        .onu_shadow_i      (onu_shadow),
        .timeline_restart_i(timeline_restart),
        .check_start_i     (check_start),
        .check_done_o      (build_check_done[b]),
        .check_status_o    (build_check_status[b]),
        .commit_swap_i     (commit_swap),
        .queue_active_o    (build_queue_active[b]),
        .busy_o            (build_busy[b]),
        .fixed_valid_i     (fixed_valid),
        .fixed_ready_o     (build_fixed_ready[b]),
        .fixed_queue_i     (fixed_queue),
        .fixed_length_i    (fixed_length),
        .fixed_done_i      (fixed_done),
        .periodic_used_i   (used_ports),
        .periodic_reserve_i(reserve_ports),
        .periodic_done_i   (periodic_done[b:0]),
        .request_i         (request),
        .request_data_i    (request_data),
        .interval_log2_o   (build_interval_log2[b]),
        .assured_phases_o  (build_assured_phases[b]),
        .response_o        (build_response[b]),
        .response_data_o   (build_response_data[b]),
        .table_req_i       (table_req),
        .table_rsp_o       (build_table_rsp[b]),
        .event_o           (build_event[b])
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

  // Reserved bits of the four service words, which read as 0
  localparam logic [3:0][31:0] SERVICE_RESERVED = {
    32'h0000_07FF, 32'h0000_0000, 32'hFF00_0000, 32'hFF00_0000
  };

  service_entry_t                  m_shadow       [NUM_QUEUES];
  service_entry_t                  m_active       [NUM_QUEUES];
  int unsigned                     m_shadow_phase [NUM_QUEUES];
  int unsigned                     m_active_phase [NUM_QUEUES];
  bucket_t                         m_bucket       [NUM_QUEUES];
  logic           [NUM_QUEUES-1:0] m_queue_active;
  bit                              m_first_commit;
  int                              m_interval;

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
      m_shadow_phase[q] = 0;
      m_active_phase[q] = 0;
      m_bucket[q] = '0;
    end
    m_queue_active = '0;
    m_first_commit = 1'b1;
    m_interval = 0;
  endfunction

  function automatic logic [CREDIT_W-1:0] words_to_credit(int words);
    return CREDIT_W'(words * 256);
  endfunction

  // Channels a valid entry's policy allows, channel 0 for every policy in the single build
  function automatic bit model_allows(service_entry_t entry, int channels, int c);
    if (channels == 1) return 1'b1;
    if (entry.policy == POLICY_CH0) return c == 0;
    if (entry.policy == POLICY_CH1) return c == 1;
    return 1'b1;
  endfunction

  function automatic int model_home(service_entry_t entry, int channels);
    return (channels > 1 && (entry.policy == POLICY_CH1 || entry.policy == POLICY_BOTH_CH1)) ? 1 :
        0;
  endfunction

  // Phases modulo 8 of the shadow table: assured queues count up from 0 and the other valid
  // entries outside TIER_FRONTHAUL count down from 7, each in index order
  function automatic void model_number_phases();
    int unsigned rank[2];
    bit assured;
    rank = '{0, 0};
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_shadow_phase[q] = 0;
      if (!m_shadow[q].valid || m_shadow[q].tier == TIER_FRONTHAUL) continue;
      assured = m_shadow[q].assured_rate != 0;
      m_shadow_phase[q] = assured ? rank[1] % 8 : 7 - rank[0] % 8;
      rank[assured]++;
    end
  endfunction

  // Service interval: the smallest k whose phases fit the records on every channel
  function automatic int model_interval(int channels);
    model_number_phases();
    for (int log2k = 0; log2k < 3; log2k++) begin
      bit fits;
      int served[2][8];
      fits = 1'b1;
      foreach (served[c, p]) served[c][p] = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        service_entry_t entry;
        entry = m_shadow[q];
        if (!entry.valid || entry.tier == TIER_FRONTHAUL) continue;
        for (int c = 0; c < channels; c++) begin
          if (model_allows(entry, channels, c)) served[c][m_shadow_phase[q]%(1<<log2k)]++;
        end
      end
      for (int c = 0; c < channels; c++) begin
        for (int p = 0; p < (1 << log2k); p++) begin
          if (served[c][p] + 2 * int'(periodic_used[c]) > MAX_GRANTS) fits = 1'b0;
        end
      end
      if (fits) return log2k;
    end
    return 3;
  endfunction

  // Frame reserve that the periodic checkers hand over when they finish, and their delay
  longint unsigned m_reserve[2];
  int unsigned m_periodic_delay;

  // Frames a window at offset o of length L touches, 0 when it cannot be planned
  function automatic int model_touched(bit on, int offset, int length);
    if (!on) return 0;
    return (offset + length - 1) / WORDS_PER_FRAME + 1;
  endfunction

  function automatic int model_overhead(int profile);
    return 2 * int'(config_shadow.drift_margin) + int'(profile_shadow[profile].guard) +
        int'(profile_shadow[profile].preamble) + int'(profile_shadow[profile].delimiter);
  endfunction

  // Window capacity as the Commit section lists its conditions
  function automatic bit model_window_fail(int channels);
    int log2k;
    int k;
    int discovery;
    int ranging;
    int widest;
    int period;
    int advance;
    int largest;
    bit discovery_on;
    bit ranging_on;
    bit poll_on;
    longint assured[2][8];
    longint extra[2][8];
    discovery_on = config_shadow.discovery_enable && config_shadow.discovery_length != 0;
    ranging_on   = config_shadow.ranging_length != 0;
    if (!discovery_on && !ranging_on) return 1'b0;
    log2k = model_interval(channels);
    k = 1 << log2k;
    discovery = model_touched(discovery_on, int'(config_shadow.discovery_offset),
                              int'(config_shadow.discovery_length));
    ranging = model_touched(ranging_on, int'(config_shadow.ranging_offset),
                            int'(config_shadow.ranging_length));
    widest = (discovery > ranging) ? discovery : ranging;
    period = (config_shadow.discovery_period == 0) ? 1 : int'(config_shadow.discovery_period);
    advance = (widest + k - 1) / k;
    if (discovery > MAX_WINDOW_FRAMES) return 1'b1;
    if (discovery_on && period < discovery + k) return 1'b1;
    if ((advance + 1) * k > 8) return 1'b1;
    poll_on = config_shadow.report_interval != 0;
    largest = 0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (model_overhead(p) > largest) largest = model_overhead(p);
    end
    foreach (assured[c, p]) begin
      assured[c][p] = 0;
      extra[c][p]   = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      service_entry_t entry;
      int home;
      int phase;
      bit is_assured;
      entry = m_shadow[q];
      if (!entry.valid || entry.tier == TIER_FRONTHAUL) continue;
      home = model_home(entry, channels);
      phase = m_shadow_phase[q] % k;
      is_assured = entry.assured_rate != 0;
      if (is_assured || poll_on) begin
        extra[home][phase] += longint'(model_overhead(int'(onu_shadow[entry.onu].profile)));
      end
      if (poll_on) extra[home][phase] += longint'(config_shadow.report_grant_words);
      if (!is_assured) continue;
      if (longint'(entry.max_rate) - longint'(entry.fixed_rate) * 256 <
          longint'(advance + 1) * longint'(entry.assured_rate)) begin
        return 1'b1;
      end
      if (longint'(entry.burst_size) * 256 < longint'(2 * advance + 1) * longint'(entry.assured_rate))
      begin
        return 1'b1;
      end
      assured[home][phase] += longint'(entry.assured_rate >> RATE_FRAC_W);
    end
    for (int c = 0; c < channels; c++) begin
      for (int p = 0; p < k; p++) begin
        if (longint'(k * (2 * advance + 1)) * assured[c][p] + extra[c][p] +
            longint'(m_reserve[c]) + longint'(largest) > WORDS_PER_FRAME) begin
          return 1'b1;
        end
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

  // Give a bucket the values of a new or changed service entry
  function automatic void model_reset_bucket(int q);
    m_bucket[q].credit = '0;
    m_bucket[q].allowance = '0;
    m_bucket[q].fixed_credit = words_to_credit(int'(m_active[q].burst_size));
  endfunction

  // Reset every bucket at a timeline restart
  function automatic void model_restart();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_reset_bucket(q);
    end
  endfunction

  function automatic void model_swap();
    m_interval = model_interval(2);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      service_entry_t old_entry;
      old_entry = m_active[q];
      m_active[q] = m_shadow[q];
      m_active_phase[q] = m_shadow_phase[q];
      if (m_first_commit || m_active[q] != old_entry) begin
        model_reset_bucket(q);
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

  // The service interval scales the cap of the general credit and the allowance, within the
  // bucket width
  function automatic sla_rsp_t model_request(sla_req_t op);
    service_entry_t entry;
    bucket_t bucket;
    longint cap;
    longint fixed_cap;
    sla_rsp_t result;
    entry = m_active[op.queue];
    bucket = m_bucket[op.queue];
    fixed_cap = longint'(entry.burst_size) * 256;
    cap = longint'(entry.burst_size) << m_interval;
    if (cap > 65535) begin
      cap = 65535;
    end
    cap = cap * 256;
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
    result.phase = 3'(m_active_phase[op.queue]);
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
        response_expected[0] = model_request(request_data);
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
    m_shadow[index][32*word+:32] = value & ~SERVICE_RESERVED[word];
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
  // Commit server
  typedef struct {
    bit swap;
    commit_status_e status;
  } commit_args_t;

  commit_args_t commit_args;
  bit commit_busy = 1'b0;

  // Hand every commit to one process. Verilator copies a module task into each call site, with
  // the model's checks that it calls, and the tests commit from some 30 places.
  task automatic commit(output commit_status_e status, input bit swap);
    commit_args.swap = swap;
    commit_busy = 1'b1;
    wait (!commit_busy);
    status = commit_args.status;
  endtask

  initial begin
    forever begin
      wait (commit_busy);
      commit_now(commit_args.status, commit_args.swap);
      commit_busy = 1'b0;
    end
  end

  task automatic commit_now(output commit_status_e status, input bit swap);
    int unsigned guard;
    int single_interval;
    commit_status_e expected;
    expected = model_check();
    single_interval = model_interval(1);
    check_start <= 1'b1;
    fixed_done <= 1'b0;
    periodic_done <= '0;
    @(posedge clk);
    check_start <= 1'b0;
    fork
      stream_fixed();
      begin
        cycles(m_periodic_delay);
        periodic_reserve[0] <= RESERVE_W'(m_reserve[0]);
        periodic_reserve[1] <= RESERVE_W'(m_reserve[1]);
        periodic_done <= '1;
      end
    join_none
    @(posedge clk);
    check(!check_done, "check_done low in the cycle after the start");
    guard = 0;
    while (!check_done && guard < 10_000) begin
      @(posedge clk);
      guard++;
    end
    check(check_done, "check done within 10,000 cycles");
    status = check_status;
    check(fixed_done && !fixed_valid, "check done after the last fixed entry");
    check(&periodic_done, "check done after the periodic checks");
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
      check(
          int'(build_interval_log2[1]) == m_interval &&
            int'(build_interval_log2[0]) == single_interval,
          $sformatf(
          "service interval 2^%0d and 2^%0d, expected 2^%0d and 2^%0d",
          build_interval_log2[1],
          build_interval_log2[0],
          m_interval,
          single_interval
          ));
      wait_idle();
      check(queue_active == m_queue_active, "queue_active recomputed");
      check_assured_phases();
    end
  endtask

  // Compare each ONU's assured phases modulo 4 in both builds with the active tables
  task automatic check_assured_phases();
    logic [NUM_ONUS-1:0][3:0] expected;
    int onus;
    expected = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (m_active[q].valid && m_active[q].tier != TIER_FRONTHAUL &&
          m_active[q].assured_rate != 0) begin
        expected[m_active[q].onu][m_active_phase[q]%4] = 1'b1;
      end
    end
    onus = 0;
    for (int o = 0; o < NUM_ONUS; o++) onus += (expected[o] != 0);
    assured_onus_seen += onus;
    for (int b = 0; b < 2; b++) begin
      check(build_assured_phases[b] == expected, $sformatf(
            "assured phases of build %0d differ from the tables, %0d ONUs with an assured queue",
            b,
            onus
            ));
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

  // Write all ones to every word of an entry and read the reserved bits back as 0
  task automatic test_reserved_bits();
    logic [31:0] value;
    int unsigned wait_cycles;
    $display("test reserved_bits: reserved service bits read as 0");
    for (int word = 0; word < 4; word++) begin
      host_write(77, word, 32'hFFFF_FFFF);
    end
    for (int word = 0; word < 4; word++) begin
      table_access(1'b0, 77, word, '0, value, wait_cycles);
      check(value == ~SERVICE_RESERVED[word], $sformatf(
            "service word %0d after writing all ones is %08h, expected %08h",
            word,
            value,
            ~SERVICE_RESERVED[word]
            ));
    end
    host_write_entry(77, '0);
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
      request <= ($urandom_range(9) != 0);
      @(posedge clk);
      if (!request) begin
        previous = '1;
      end
    end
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

  // Refill one queue, interleaved with reads of the next queue, then read it
  task automatic refill_and_read(queue_t q, int count, output sla_rsp_t value);
    for (int k = 0; k < count; k++) begin
      send_request(make_request(SLA_REFILL, q));
      send_request(make_request(SLA_READ, q + 1'b1));
    end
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
    refill_and_read(10'd600, 12, value);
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

  // Scale the cap of one queue by the service interval, and saturate it at the bucket width
  task automatic test_interval_cap();
    service_entry_t entry;
    sla_rsp_t value;
    $display("test interval_cap: credit and allowance capped at k times the burst size");

    // Give 600 valid queues to channel 0, so two phases of 300 fit the records and k is 2
    entry = '0;
    entry.valid = 1'b1;
    entry.tier = TIER_BEST_EFFORT;
    for (int q = 0; q < 600; q++) begin
      if (m_shadow[q] != entry) host_write_entry(q, entry);
    end
    commit_entry(10'd610, TIER_NON_ASSURED, 10, 20, 40, 50);
    check(m_interval == 1, $sformatf("600 queues give k = %0d", 1 << m_interval));
    refill_and_read(10'd610, 10, value);
    check_bucket(value, 100, 100, 50, "refills capped at twice the burst size");

    // Saturate the cap at the bucket width with the largest burst
    commit_entry(10'd610, TIER_NON_ASSURED, 0, 65535, 65535, 65535);
    refill_and_read(10'd610, 3, value);
    check_bucket(value, 65535, 65535, 65535, "refills with the largest burst");

    // Take 200 periodic entries per channel, so only k = 4 leaves room for 150 queues a phase
    periodic_used[0] = 8'd100;
    periodic_used[1] = 8'd100;
    entry.policy = POLICY_BOTH_CH0;
    for (int q = 600; q < 900; q++) begin
      if (m_shadow[q] != entry) host_write_entry(q, entry);
    end
    commit_entry(10'd610, TIER_NON_ASSURED, 10, 20, 40, 50);
    check(m_interval == 2, $sformatf("900 queues beside 100 entries give k = %0d", 1 << m_interval
          ));
    refill_and_read(10'd610, 12, value);
    check_bucket(value, 200, 200, 50, "refills capped at four times the burst size");

    // Return to an empty table and k = 1
    periodic_used[0] = '0;
    periodic_used[1] = '0;
    for (int q = 0; q < 900; q++) begin
      if (q != 610) host_write_entry(q, '0);
    end
    commit_entry(10'd610, TIER_NON_ASSURED, 10, 20, 40, 50);
    check(m_interval == 0, "an almost empty table gives k = 1");
  endtask

  // Write the window test entries of ONU 0: queue 0 assured on channel 0 and queue 1 assured on
  // channel 1 in the dual build, with rates in words
  task automatic window_entries(int assured, int maximum, int burst, int assured1, int fixed0);
    service_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.tier = TIER_NON_ASSURED;
    entry.policy = POLICY_BOTH_CH0;
    entry.fixed_rate = RATE_INT_W'(fixed0);
    entry.assured_rate = RATE_W'(assured * 256);
    entry.max_rate = RATE_W'((maximum + fixed0) * 256);
    entry.burst_size = BURST_W'(burst);
    if (m_shadow[0] != entry) host_write_entry(0, entry);
    entry.policy = POLICY_BOTH_CH1;
    entry.fixed_rate = '0;
    entry.assured_rate = RATE_W'(assured1 * 256);
    entry.max_rate = RATE_W'(maximum * 256);
    entry.valid = assured1 != 0;
    if (m_shadow[1] != entry) host_write_entry(1, entry);
  endtask

  // Commit and compare both builds with the status the specification gives
  task automatic window_commit(commit_status_e dual, commit_status_e single, string what);
    commit_status_e status;
    commit(status, 1'b0);
    check(status == dual, $sformatf("dual build: %s gives %s", what, status.name()));
    check(single_check_status == single, $sformatf(
          "single build: %s gives %s", what, single_check_status.name()));
  endtask

  task automatic window_discovery(bit enable, int period, int offset, int length);
    config_shadow.discovery_enable = enable;
    config_shadow.discovery_period = 8'(period);
    config_shadow.discovery_offset = word_t'(offset);
    config_shadow.discovery_length = window_len_t'(length);
  endtask

  typedef struct {
    int period;
    int offset;
    int length;
    int assured;
    int maximum;
    int burst;
    int assured1;
    int reserve0;
    commit_status_e dual;
    commit_status_e single;
    string what;
  } window_case_t;

  window_case_t window_cases[$];

  function automatic void window_case(int period, int offset, int length, int assured, int maximum,
                                      int burst, int assured1, int reserve0, commit_status_e dual,
                                      commit_status_e single, string what);
    window_case_t item;
    item = '{
        period,
        offset,
        length,
        assured,
        maximum,
        burst,
        assured1,
        reserve0,
        dual,
        single,
        what
    };
    window_cases.push_back(item);
  endfunction

  // List the cases with the status the specification gives for each build. With two queues
  // k is 1, so a window touching w frames covers J = w services. The profiles are empty and the
  // drift margin 0, so no overhead is counted, and each channel's reserve is MAX_SPAN plus
  // reserve0 on channel 0.
  function automatic void window_boundaries();
    commit_status_e full;
    commit_status_e ok;
    full = COMMIT_WINDOW_CAPACITY;
    ok   = COMMIT_OK;
    window_cases.delete();

    // One frame, J = 1: the credit needs 2 rates and the cap 3 rates
    window_case(16, 0, 48600, 1000, 2000, 3000, 0, 0, ok, ok, "one frame with room");
    window_case(16, 0, 48600, 1000, 1999, 3000, 0, 0, full, full, "maximum rate one word short");
    window_case(16, 0, 48600, 1000, 2000, 2999, 0, 0, full, full, "burst size one word short");
    window_case(16, 0, 48600, 1000, 1000, 1000, 0, 0, full, full, "rates equal to the assured");

    // A window one word longer, or one word later, touches two frames, J = 2
    window_case(16, 0, 48601, 1000, 2000, 3000, 0, 0, full, full, "two frames, one frame room");
    window_case(16, 1, 48600, 1000, 3000, 5000, 0, 0, ok, ok, "two frames with room");
    window_case(16, 1, 48600, 1000, 3000, 4999, 0, 0, full, full, "two frames, cap short");

    // Six frames need a period of 7, and J = 6 needs 7 rates of credit and 13 of cap
    window_case(7, 0, 291600, 100, 700, 1300, 0, 0, ok, ok, "six frames every 7");
    window_case(6, 0, 291600, 100, 700, 1300, 0, 0, full, full, "six frames every 6");
    window_case(7, 1, 291600, 100, 800, 1500, 0, 0, full, full, "seven frames every 7");

    // No window may touch a seventh frame, whatever its period and rates
    window_case(7, 1, 291599, 100, 700, 1300, 0, 0, ok, ok, "six frames to the last word");
    window_case(8, 1, 291600, 100, 800, 1500, 0, 0, full, full, "seven frames every 8");

    // The period must leave one frame between windows, and 0 counts as 1
    window_case(2, 0, 48600, 1000, 2000, 3000, 0, 0, ok, ok, "one frame every 2");
    window_case(1, 0, 48600, 1000, 2000, 3000, 0, 0, full, full, "one frame every frame");
    window_case(0, 0, 1, 1000, 2000, 3000, 0, 0, full, full, "period 0");

    // Words: 3 * S and the reserve of a channel within 48,600
    window_case(16, 0, 1000, 13469, 26938, 40407, 0, 0, ok, ok, "40407 words and MAX_SPAN");
    window_case(16, 0, 1000, 13469, 26938, 40407, 0, 1, ok, ok, "reserve to the last word");
    window_case(16, 0, 1000, 13469, 26938, 40407, 0, 2, full, full, "reserve one word over");
    window_case(16, 0, 1000, 13470, 26940, 40410, 0, 0, full, full, "assured one word over");
    window_case(16, 0, 1000, 10000, 20000, 30000, 10000, 0, ok, full,
                "10000 words on each channel");
    window_case(16, 0, 1000, 1000, 2000, 3000, 0, 37408, ok, ok, "reserve of 45600 words");
    window_case(16, 0, 1000, 1000, 2000, 3000, 0, 37409, full, full, "reserve of 45601 words");

    // Nothing is checked without a length
    window_case(16, 0, 0, 1000, 1000, 1000, 0, 0, ok, ok, "zero length");
  endfunction

  task automatic window_run_cases();
    foreach (window_cases[k]) begin
      window_discovery(1'b1, window_cases[k].period, window_cases[k].offset,
                       window_cases[k].length);
      window_entries(window_cases[k].assured, window_cases[k].maximum, window_cases[k].burst,
                     window_cases[k].assured1, 0);
      m_reserve[0] = MAX_SPAN + window_cases[k].reserve0;
      window_commit(window_cases[k].dual, window_cases[k].single, window_cases[k].what);
    end
    m_reserve[0] = MAX_SPAN;
  endtask

  task automatic window_ranging(int offset, int length);
    config_shadow.ranging_offset = word_t'(offset);
    config_shadow.ranging_length = len_t'(length);
  endtask

  task automatic window_poll(int interval, int words);
    config_shadow.report_interval = 8'(interval);
    config_shadow.report_grant_words = len_t'(words);
  endtask

  task automatic window_profile(int profile, int guard, int preamble, int delimiter);
    profile_shadow[profile].guard = 8'(guard);
    profile_shadow[profile].preamble = 8'(preamble);
    profile_shadow[profile].delimiter = 4'(delimiter);
  endtask

  task automatic test_window_capacity();
    service_entry_t entry;
    $display("test window_capacity: assured service on both sides of the discovery windows");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (m_shadow[q] != '0) begin
        host_write_entry(q, '0);
      end
    end

    // Run the boundary cases
    window_boundaries();
    window_run_cases();
    window_discovery(1'b0, 16, 0, 48600);
    window_entries(1000, 1000, 1000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "discovery disabled");

    // The fixed rate takes no words of the frame, since the reserve holds its footprints
    window_discovery(1'b1, 16, 0, 1000);
    window_entries(13469, 26938, 40407, 0, 5000);
    window_commit(COMMIT_OK, COMMIT_OK, "fixed rate beside a full phase");

    // With 600 queues k is 2, so a one-frame window covers J = 1 service of a queue
    entry = '0;
    entry.valid = 1'b1;
    entry.tier = TIER_BEST_EFFORT;
    for (int q = 2; q < 600; q++) begin
      host_write_entry(q, entry);
    end
    window_discovery(1'b1, 3, 0, 48600);
    window_entries(1000, 2000, 3000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "one frame every 3 at k = 2");
    window_discovery(1'b1, 2, 0, 48600);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY, "one frame every 2 at k = 2");
    window_discovery(1'b1, 8, 0, 291600);
    window_entries(1000, 4000, 7000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "six frames every 8 at k = 2");
    window_discovery(1'b1, 8, 0, 48600);
    window_entries(6734, 13468, 20202, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "2 * 3 * 6734 words and MAX_SPAN at k = 2");
    window_entries(6735, 13470, 20205, 0, 0);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "2 * 3 * 6735 words and MAX_SPAN at k = 2");

    // Report the rate check ahead of the window check
    window_entries(1000, 1000, 1000, 0, 0);
    entry = m_shadow[0];
    entry.max_rate = RATE_W'(999 * 256);
    host_write_entry(0, entry);
    window_commit(COMMIT_SERVICE_RATE, COMMIT_SERVICE_RATE, "a rate failure beside the window");

    // Leave the table empty and discovery disabled for the tests that follow
    for (int q = 0; q < 600; q++) begin
      host_write_entry(q, '0);
    end
    window_discovery(1'b0, 0, 0, 0);
  endtask

  // Directed ranging windows count as windows of their own, with or without discovery
  task automatic test_window_ranging();
    $display("test window_ranging: directed windows set J and enable the check on their own");
    window_discovery(1'b0, 0, 0, 0);
    window_ranging(0, 48600);
    window_entries(1000, 1000, 1000, 0, 0);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "ranging window alone refuses rates equal to the assured");
    window_ranging(0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "ranging length 0 leaves the check off");

    // One frame to the last word, then one word past it
    window_ranging(0, 48600);
    window_entries(1000, 2000, 3000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "one-frame ranging window, J = 1");
    window_ranging(1, 48600);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "two-frame ranging window with one frame of room");
    window_entries(1000, 3000, 5000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "two-frame ranging window, J = 2");

    // The longest ranging window touches three frames
    window_ranging(48599, 48602);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "three-frame ranging window with two frames of room");
    window_entries(1000, 4000, 7000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "three-frame ranging window, J = 3");
    window_ranging(48599, 48601);
    window_entries(1000, 3000, 5000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "ranging window one word short of a third frame");

    // The wider of the two windows sets J, and only discovery sets the period condition
    window_discovery(1'b1, 2, 0, 48600);
    window_ranging(1, 48600);
    window_entries(1000, 2000, 3000, 0, 0);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "one-frame discovery beside a two-frame ranging window");
    window_entries(1000, 3000, 5000, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "period 2 holds beside a two-frame ranging window");
    window_discovery(1'b1, 16, 0, 97201);
    window_ranging(0, 48600);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "three-frame discovery beside a one-frame ranging window");

    window_discovery(1'b0, 0, 0, 0);
    window_ranging(0, 0);
  endtask

  // Overheads of the granted queues, the largest overhead and the poll grants
  task automatic test_window_overheads();
    service_entry_t entry;
    $display("test window_overheads: ovh per granted queue, O and the poll words in a phase");
    window_discovery(1'b1, 16, 0, 1000);
    config_shadow.drift_margin = 3'd3;

    // Profile 1 has ovh 164, ONU 0 uses it and is the only profile in use
    window_profile(1, 100, 50, 8);
    onu_shadow[0].profile = 2'd1;
    window_entries(13360, 26720, 40080, 0, 0);
    window_commit(COMMIT_OK, COMMIT_OK, "3 * 13360 + 164 + 8192 + 164 words");
    m_reserve[0] = MAX_SPAN + 1;
    m_reserve[1] = MAX_SPAN + 1;
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY, "one word past with overheads");
    m_reserve = '{MAX_SPAN, MAX_SPAN};

    // A larger profile that no ONU uses still sets O
    window_profile(3, 101, 50, 8);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY, "O from an unused profile");
    window_profile(3, 100, 50, 8);
    window_commit(COMMIT_OK, COMMIT_OK, "O equal to the profile in use");

    // The drift margin counts twice in every overhead
    config_shadow.drift_margin = 3'd4;
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY, "drift margin one word more");
    config_shadow.drift_margin = 3'd3;

    // A best effort queue of the phase counts only while polling is on
    entry = '0;
    entry.valid = 1'b1;
    entry.tier = TIER_BEST_EFFORT;
    entry.policy = POLICY_BOTH_CH0;
    host_write_entry(2, entry);
    window_entries(10000, 20000, 30000, 0, 0);
    window_poll(0, 60000);
    window_commit(COMMIT_OK, COMMIT_OK, "poll words off");
    window_poll(4, 4958);
    window_commit(COMMIT_OK, COMMIT_OK, "two queues polled to the last word");
    window_poll(4, 4959);
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY, "two queues polled, one over");

    // A fronthaul queue is never polled by the pass
    entry.tier = TIER_FRONTHAUL;
    host_write_entry(2, entry);
    window_commit(COMMIT_OK, COMMIT_OK, "fronthaul queue not polled");

    // A best effort queue homed on channel 1 counts there in the dual build
    entry.tier = TIER_BEST_EFFORT;
    entry.policy = POLICY_BOTH_CH1;
    entry.onu = 8'd0;
    host_write_entry(2, entry);
    window_commit(COMMIT_OK, COMMIT_WINDOW_CAPACITY, "polled queue on channel 1");

    // A late periodic reserve is waited for
    window_poll(0, 0);
    host_write_entry(2, '0);
    window_entries(13360, 26720, 40080, 0, 0);
    m_periodic_delay = 3000;
    m_reserve[0] = MAX_SPAN + 1;
    window_commit(COMMIT_WINDOW_CAPACITY, COMMIT_WINDOW_CAPACITY,
                  "reserve one word over after the sweep");
    m_reserve[0] = MAX_SPAN;
    window_commit(COMMIT_OK, COMMIT_OK, "reserve to the last word after the sweep");
    m_periodic_delay = 0;

    for (int p = 0; p < NUM_PROFILES; p++) profile_shadow[p] = '0;
    onu_shadow[0].profile = '0;
    config_shadow.drift_margin = '0;
    window_discovery(1'b0, 0, 0, 0);
    for (int q = 0; q < 3; q++) begin
      if (m_shadow[q] != '0) host_write_entry(q, '0);
    end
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

  // Pulse a restart for one cycle. The bucket unit is busy from the next cycle on.
  task automatic pulse_restart();
    timeline_restart <= 1'b1;
    @(posedge clk);
    timeline_restart <= 1'b0;
  endtask

  // Fill every bucket, then restart with requests in flight, again during the bucket reset, and
  // next to a commit. Every later read must find the reset values of the model.
  task automatic test_restart_buckets();
    commit_status_e status;
    sla_rsp_t value;
    int unsigned waited;
    service_entry_t changed;
    $display("test restart_buckets: a restart resets every bucket as a commit resets a new entry");
    repeat (2) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        send_request(make_request(SLA_REFILL, 10'(q)));
      end
    end
    send_request(random_debit(10'd5));
    send_request(make_request(SLA_REFILL, 10'd6));
    request <= 1'b0;
    pulse_restart();
    model_restart();
    check(!busy, "the bucket unit is free in the restart cycle");
    @(posedge clk);
    check(busy, "the bucket unit is busy from the cycle after the restart");
    count_busy(waited);
    check(waited <= NUM_QUEUES + SLA_LATENCY + 4, $sformatf(
          "the bucket reset took %0d cycles against %0d", waited, NUM_QUEUES + SLA_LATENCY + 4));
    read_all_buckets();

    // A second restart during the reset starts it again
    for (int q = 0; q < 64; q++) begin
      send_request(make_request(SLA_REFILL, 10'(q)));
    end
    request <= 1'b0;
    pulse_restart();
    model_restart();
    cycles(300);
    pulse_restart();
    count_busy(waited);
    check(waited >= NUM_QUEUES, $sformatf(
          "the bucket unit was busy %0d cycles after a second restart", waited));
    read_all_buckets();

    // Take the burst size of a changed entry from the tables in force
    changed = m_shadow[7];
    changed.valid = 1'b1;
    changed.burst_size = changed.burst_size + 16'd17;
    host_write_entry(7, changed);
    commit(status, 1'b1);
    check(status == COMMIT_OK, "changed burst size passes");
    wait_idle();
    for (int q = 0; q < 16; q++) begin
      send_request(make_request(SLA_REFILL, 10'(q)));
    end
    request <= 1'b0;
    pulse_restart();
    model_restart();
    @(posedge clk);
    wait_idle();
    read_all_buckets();
    read_bucket(10'd7, value);
    check(value.fixed_credit == changed.burst_size, $sformatf(
          "queue 7 restarted with fixed credit %0d, expected %0d",
          value.fixed_credit,
          changed.burst_size
          ));
  endtask

  // Count the cycles until the bucket unit is free
  task automatic count_busy(output int unsigned waited);
    waited = 0;
    while (busy && waited < 4 * NUM_QUEUES) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Read every bucket, which the response check compares with the model
  task automatic read_all_buckets();
    for (int q = 0; q < NUM_QUEUES; q += 2) begin
      send_request(make_request(SLA_READ, 10'(q)));
      send_request(make_request(SLA_READ, 10'(q + 1)));
    end
    flush_requests();
  endtask

  // Pulse a restart and start a commit check lead cycles after it, or before it when lead is
  // negative. The check must run after the bucket reset that goes before it.
  task automatic restart_and_check(int lead, output commit_status_e status);
    fork
      begin
        if (lead < 0) cycles(-lead);
        pulse_restart();
        model_restart();
      end
      begin
        if (lead > 0) cycles(lead);
        commit(status, 1'b1);
      end
    join
    wait_idle();
  endtask

  // Meet a restart with a check while the bucket requests before it still drain
  task automatic test_restart_check();
    commit_status_e status;
    $display("test restart_check: a check that meets a waiting restart runs after the reset");
    for (int lead = 0; lead < SLA_LATENCY - 1; lead++) begin
      for (int q = 0; q < 8; q++) begin
        send_request(make_request(SLA_REFILL, 10'(q)));
      end
      request <= 1'b0;
      restart_and_check(lead, status);
      check(status == model_check(), $sformatf(
            "check %0d cycles after a restart with requests in flight", lead));
      read_all_buckets();
    end
  endtask

  // Restart and check while the clear sweep after reset runs, in either order and together
  task automatic test_clear_check();
    commit_status_e status;
    const int leads[3] = '{-300, 0, 300};
    $display("test clear_check: a restart and a check during the clear sweep both run");
    foreach (leads[k]) begin
      rst_n <= 1'b0;
      cycles(2);
      model_reset();
      rst_n <= 1'b1;
      cycles(100);
      check(busy, "clear sweep still runs");
      restart_and_check(leads[k], status);
      check(status == COMMIT_OK, $sformatf(
            "check of empty tables %0d cycles after a restart during the clear", leads[k]));
      read_all_buckets();
    end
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
    periodic_used[0] = '0;
    periodic_used[1] = '0;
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
    timeline_restart = 1'b0;
    request = 1'b0;
    request_data = '0;
    config_shadow = '0;
    for (int p = 0; p < NUM_PROFILES; p++) profile_shadow[p] = '0;
    m_reserve = '{MAX_SPAN, MAX_SPAN};
    m_periodic_delay = 0;
    periodic_reserve = '{RESERVE_W'(MAX_SPAN), RESERVE_W'(MAX_SPAN)};
    periodic_done = '1;
    table_req = '0;
    model_reset();
    cycles(3);

    test_reset_clear();
    test_host_access();
    test_reserved_bits();
    test_fixed_lengths();
    test_checks();
    test_swap();
    test_bucket_init();
    test_random_buckets(5000);
    test_caps_floors();
    test_interval_cap();
    test_invalid_refill();
    test_window_capacity();
    test_window_ranging();
    test_window_overheads();
    load_table();
    commit_ok();
    test_random_buckets(5000);
    test_restart_buckets();
    test_random_buckets(1000);
    test_restart_check();
    test_reset_traffic();
    test_forward_fraction();
    test_clear_check();
    $display("assured phases checked at every swap, %0d ONUs with an assured queue in all",
             assured_onus_seen);
    check(assured_onus_seen > 0, "assured phases compared on tables with assured queues");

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
