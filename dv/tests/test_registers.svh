// Register test

// Check a read-write register: it takes a legal value and refuses the others
task automatic check_range(bit [15:0] address, bit [31:0] field_mask, bit [31:0] reset_value,
                           bit [31:0] legal, bit [31:0] refused[$]);
  u_host.read_expect(address, reset_value, field_mask);
  foreach (refused[i]) begin
    u_host.write_expect(address, refused[i], RESP_SLVERR);
    u_host.read_expect(address, reset_value, field_mask);
  end
  reg_write(address, legal);
  u_host.read_expect(address, legal, field_mask);
  reg_write(address, reset_value);
endtask

// Check that frames of consecutive normal maps follow each other
task automatic check_frame_sequence(int unsigned channel, int unsigned first_index);
  bit ok;
  ok = 1;
  for (int i = first_index + 1; i < env.sinks[channel].normal_headers.size(); i++) begin
    if (env.sinks[channel].normal_headers[i] != env.sinks[channel].normal_headers[i-1] + 1) ok = 0;
  end
  check(ok && env.sinks[channel].normal_headers.size() > first_index + 1, $sformatf(
        "channel %0d maps built once each and in order from index %0d", channel, first_index));
endtask

task automatic test_registers();
  bit [31:0] data;
  bit [31:0] second;
  bit [31:0] status;
  bit [1:0] write_response;
  bit [1:0] read_response;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  bit [31:0] refused[$];
  longint tod_first;
  longint tod_second;
  int unsigned tod_frame;
  int unsigned pps_before;
  int unsigned headers_before[TB_CHANNELS];
  verdict_rec_t verdict;
  longint unsigned latency;
  profile_entry_t profile;

  info("registers: reset values");
  u_host.read_expect(REG_ID, BLOCK_ID);
  u_host.read_expect(REG_BUILD, {16'h0, 8'd1, 6'd0, 2'(NUM_CHANNELS)}, 32'h0000_FF03);
  u_host.read_expect(REG_CONTROL, 32'h0, 32'h1);
  u_host.read_expect(REG_STATUS, 32'h2, 32'h1F);
  u_host.read_expect(REG_COMMIT_STATUS, COMMIT_OK, 32'hF);
  u_host.read_expect(REG_NEXT_FRAME, 32'h0);
  u_host.read_expect(REG_IRQ_STATUS, 32'h0, 32'hFF);
  u_host.read_expect(REG_IRQ_MASK, 32'h0, 32'hFF);
  u_host.read_expect(REG_EVENT_STATUS, 32'h0);
  u_host.read_expect(REG_AGE_LIMIT, 32'h0, 32'hFF);
  u_host.read_expect(REG_FRONTHAUL_MARGIN, 32'h0, 32'hFFFF);
  u_host.read_expect(REG_REPORT_POLL, 32'h0, 32'hFFFF_00FF);
  u_host.read_expect(REG_DISCOVERY, 32'h0, 32'h0007_FF01);
  u_host.read_expect(REG_DISCOVERY_WINDOW, 32'h0);
  u_host.read_expect(REG_DISCOVERY_LENGTH, 32'h0);
  u_host.read_expect(REG_RANGING_WINDOW, 32'h0);
  u_host.read_expect(REG_EVENT_DATA, 32'h0);
  u_host.read_expect(REG_WINDOW_DEFERRED, 32'h0);
  u_host.read_expect(REG_WINDOW_FORCED, 32'h0);
  u_host.read_expect(REG_ITEMS_SUSPENDED, 32'h0);
  wait_word(20_000);
  reg_read(REG_FRAME, data);
  check(data == current_frame, $sformatf(
        "FRAME reads %0d in receiver frame %0d", data, current_frame));

  info("registers: ranges and refused writes");
  refused = '{32'd1, 32'd9, 32'd0};
  check_range(REG_MAP_LEAD, 32'hF, 32'd4, 32'd6, refused);
  refused = '{32'd999, 32'd70_001};
  check_range(REG_MAP_DEADLINE, 32'h1_FFFF, 32'd60_000, 32'd1_000, refused);
  refused = '{32'd0};
  check_range(REG_DRIFT_MARGIN, 32'h7, 32'd1, 32'd7, refused);
  refused = '{32'd0, 32'd9};
  check_range(REG_ROUND_LIMIT, 32'hF, 32'd4, 32'd8, refused);
  refused = '{32'd0};
  check_range(REG_FILTER_COUNT, 32'hF, 32'd4, 32'd15, refused);
  refused = {};
  check_range(REG_QUANTUM, 32'hFFFF, 32'd64, 32'd300, refused);
  refused = '{32'd48_600, 32'h0000_FFFF};
  check_range(REG_DISCOVERY_WINDOW, 32'hFFFF, 32'd0, 32'd48_599, refused);
  refused = '{32'd291_601, 32'h0007_FFFF};
  check_range(REG_DISCOVERY_LENGTH, 32'h7_FFFF, 32'd0, 32'd291_600, refused);
  refused = '{{16'd100, 16'd48_600}};
  check_range(REG_RANGING_WINDOW, 32'hFFFF_FFFF, 32'd0, {16'hFFFF, 16'd48_599}, refused);
  u_host.write_expect(REG_QUANTUM, 32'd5, RESP_SLVERR, 4'h3);
  u_host.read_expect(REG_QUANTUM, 32'd64, 32'hFFFF);

  // Read-only locations refuse writes and keep their value
  u_host.write_expect(REG_ID, 32'h0, RESP_SLVERR);
  u_host.read_expect(REG_ID, BLOCK_ID);
  u_host.write_expect(REG_BUILD, 32'h0, RESP_SLVERR);
  u_host.write_expect(REG_STATUS, 32'h0, RESP_SLVERR);
  u_host.write_expect(REG_COMMIT_STATUS, 32'h5, RESP_SLVERR);
  u_host.read_expect(REG_COMMIT_STATUS, COMMIT_OK, 32'hF);
  u_host.write_expect(REG_NEXT_FRAME, 32'h5, RESP_SLVERR);
  u_host.write_expect(REG_EVENT_DATA, 32'h5, RESP_SLVERR);
  u_host.write_expect(REG_WINDOW_DEFERRED, 32'h5, RESP_SLVERR);
  u_host.write_expect(REG_WINDOW_FORCED, 32'h5, RESP_SLVERR);
  u_host.write_expect(REG_ITEMS_SUSPENDED, 32'h5, RESP_SLVERR);
  u_host.read_expect(REG_ITEMS_SUSPENDED, 32'h0);
  u_host.write_expect(REG_COMMIT_FRAME, 32'h5, RESP_SLVERR);
  u_host.write_expect(16'(TABLE_QUEUE_STATE + 16'h10), 32'h5, RESP_SLVERR);

  // Unmapped addresses decode to an error
  u_host.read_expect(16'h00A0, 32'h0, 32'h0, RESP_DECERR);
  u_host.read_expect(16'h00FC, 32'h0, 32'h0, RESP_DECERR);
  u_host.read_expect(16'h0FFC, 32'h0, 32'h0, RESP_DECERR);
  u_host.read_expect(16'h1020, 32'h0, 32'h0, RESP_DECERR);
  u_host.read_expect(16'h1120, 32'h0, 32'h0, RESP_DECERR);
  u_host.write_expect(16'h00A0, 32'h1, RESP_DECERR);
  u_host.write_expect(16'h1020, 32'h1, RESP_DECERR);
  if (NUM_CHANNELS == 1) begin
    u_host.read_expect(16'(TABLE_PERIODIC + CHANNEL_STRIDE), 32'h0, 32'h0, RESP_DECERR);
    u_host.write_expect(16'(TABLE_PERIODIC + CHANNEL_STRIDE), 32'h0, RESP_DECERR);
    u_host.read_expect(16'(TABLE_EQD + CHANNEL_STRIDE), 32'h0, 32'h0, RESP_DECERR);
    u_host.write_expect(16'(TABLE_EQD + CHANNEL_STRIDE), 32'h0, RESP_DECERR);
  end

  // A write and a read presented together are both served, the write first
  u_host.write_and_read(REG_QUANTUM, 32'd77, REG_QUANTUM, write_response, data, read_response);
  check(
      write_response == RESP_OKAY && read_response == RESP_OKAY && data[15:0] == 16'd77, $sformatf(
      "write and read together returned %0d, %0d and 0x%08h", write_response, read_response, data));
  reg_write(REG_QUANTUM, 32'd64);

  info("registers: time of day");
  u_host.read_expect(REG_STATUS, 32'h0, 32'h4);
  u_time.load(48'd1_000, 30'd500);
  u_time.pps_pulse();
  wait_word(100);
  wait_word(20_000);
  u_host.read_expect(REG_STATUS, 32'h4, 32'h4);
  reg_read(REG_TOD_SECONDS_LO, data);
  reg_read(REG_TOD_SECONDS_HI, second);
  tod_first = longint'({second[15:0], data}) * 1_000_000_000;
  reg_read(REG_TOD_NANOSECONDS, data);
  check(data[31], "TOD_NANOSECONDS valid after a load at PPS");
  tod_first += longint'(data[29:0]);
  reg_read(REG_TOD_FRAME, data);
  tod_frame = data;
  check(data == current_frame, $sformatf("TOD_FRAME %0d in frame %0d", data, current_frame));
  wait_word(20_000);
  reg_read(REG_TOD_SECONDS_LO, data);
  reg_read(REG_TOD_SECONDS_HI, second);
  tod_second = longint'({second[15:0], data}) * 1_000_000_000;
  reg_read(REG_TOD_NANOSECONDS, data);
  tod_second += longint'(data[29:0]);
  reg_read(REG_TOD_FRAME, data);
  check(
      data == tod_frame + 1 && (tod_second - tod_first == 125_000 ||
                                  tod_second - tod_first == 124_999),
      $sformatf(
      "snapshots one frame apart differ by %0d ns and %0d frames",
      tod_second - tod_first,
      data - tod_frame
      ));
  reg_read(REG_PPS_SECONDS_LO, data);
  reg_read(REG_PPS_COUNT, data);
  pps_before = data[7:0];
  u_time.pps_pulse();
  wait_word(100);
  reg_read(REG_PPS_SECONDS_LO, data);
  reg_read(REG_PPS_COUNT, data);
  check(data[7:0] == 8'(pps_before + 1), $sformatf(
        "PPS count went from %0d to %0d", pps_before, data[7:0]));

  info("registers: cooperative requests refused before any fronthaul entry");
  u_du.request(16'h1234, 10'd5, 32'd1000, 32'd0, 30'd0);
  u_du.wait_verdict(verdict, latency);
  check(
      verdict.tag == 16'h1234 && verdict.queue == 5 && !verdict.admit &&
        verdict.reason == REASON_UNKNOWN_QUEUE && verdict.channel == 0 && verdict.frame == 0 &&
        verdict.start_word == 0,
      $sformatf("verdict %016h for a queue without fronthaul entry", 64'(verdict)));
  check(latency <= 64, $sformatf("verdict left %0d cycles after the request", latency));
  u_du.request(16'h1235, 10'd5, 32'd0, 32'd0, 30'd0);
  u_du.wait_verdict(verdict, latency);
  check(verdict.tag == 16'h1235 && !verdict.admit && verdict.reason == REASON_MALFORMED, $sformatf(
        "verdict %016h for a request of zero bytes", 64'(verdict)));
  u_du.request(16'h1236, 10'd5, 32'd64, 32'd0, 30'd1_000_000_000);
  u_du.wait_verdict(verdict, latency);
  check(verdict.tag == 16'h1236 && !verdict.admit && verdict.reason == REASON_MALFORMED, $sformatf(
        "verdict %016h for nanoseconds out of range", 64'(verdict)));

  info("registers: refused commits");
  add_periodic(0, 0, PERIODIC_FIXED, 0, 0, 20_000, 100);
  add_periodic(0, 1, PERIODIC_FIXED, 2, 1, 10_000, 100);
  commit(COMMIT_PERIODIC_ORDER);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_COMMIT_REFUSED, COMMIT_PERIODIC_ORDER) == 1,
        "EVT_COMMIT_REFUSED raised with the failing check");
  add_periodic(0, 0, PERIODIC_UNUSED, 0, 0, 0, 0);
  add_periodic(0, 1, PERIODIC_UNUSED, 0, 0, 0, 0);

  // Put queue 1 of ONU 1 between the two queues of ONU 0
  add_queue(0, 0, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 100, 0, 100, 0);
  add_queue(1, 1, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 100, 0, 100, 0);
  add_queue(2, 0, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 100, 0, 100, 0);
  commit(COMMIT_ONU_RANGE);
  add_queue(1, 0, TIER_BEST_EFFORT, POLICY_CH0, 1, 0, 100, 0, 100, 0);

  // Raise the rx reset offset of profile 0 one word past its overhead
  profile = '0;
  profile.guard = 8;
  profile.preamble = 16;
  profile.delimiter = 4;
  profile.rx_reset_offset = 29;
  write_profile(0, profile);
  commit(COMMIT_PROFILE_OFFSET);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_COMMIT_REFUSED, COMMIT_ONU_RANGE) == 1 && count_events(
        types, ids, EVT_COMMIT_REFUSED, COMMIT_PROFILE_OFFSET) == 1,
        "EVT_COMMIT_REFUSED raised for the queue ranges and the strobe offset");
  for (int q = 0; q < 3; q++) write_service(q, '0);
  write_profile(0, '0);

  info("registers: commit while pending");
  setup_basic();
  reg_write(REG_IRQ_MASK, 32'(1 << IRQ_COMMIT));
  reg_write(REG_IRQ_STATUS, 32'hFF);
  while (word_count < 300 || word_count > 20_000) @(negedge clk_core);
  reg_write(REG_COMMIT, 32'h1);
  follow_commit_swap(model.commit_swaps);

  // Building is disabled, so the commit stays pending until the next tick swaps it
  reg_read(REG_COMMIT_STATUS, status);
  check(status[3:0] == COMMIT_PENDING, $sformatf("commit status %0d before the tick", status[3:0]));
  u_host.write_expect(REG_COMMIT, 32'h1, RESP_SLVERR);
  u_host.write_expect(16'(TABLE_SERVICE + 16'h3F0), 32'h0, RESP_SLVERR);
  u_host.write_expect(REG_DISCOVERY_LENGTH, 32'h0, RESP_SLVERR);
  for (int i = 0; i < 20_000 && status[3:0] == COMMIT_PENDING; i++) begin
    reg_read(REG_COMMIT_STATUS, status);
  end
  wait_model_settled();
  check(status[3:0] == COMMIT_OK, $sformatf("commit status %0d", status[3:0]));
  check_commit_registers("commit while disabled");
  wait_ticks(1);
  u_host.read_expect(REG_IRQ_STATUS, 32'(1 << IRQ_COMMIT), 32'(1 << IRQ_COMMIT));
  check(irq === 1'b1, "irq_o high for a masked commit cause");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_COMMIT));
  u_host.read_expect(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_COMMIT));
  wait_core(4);
  check(irq === 1'b0, "irq_o low after the cause was cleared");
  reg_write(REG_IRQ_MASK, 32'h0);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_COMMIT_DONE) == 1, "EVT_COMMIT_DONE raised once");

  info("registers: map lead refused while enabled");
  set_enable(1);
  wait_ticks(3);
  u_host.write_expect(REG_MAP_LEAD, 32'd3, RESP_SLVERR);
  u_host.read_expect(REG_MAP_LEAD, 32'd4, 32'hF);
  u_host.read_expect(REG_STATUS, 32'h11, 32'h11);
  u_host.read_expect(REG_STATUS, 32'h01, 32'h11);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_LEAD_REFUSED) == 1, "EVT_LEAD_REFUSED raised once");
  wait_word(20_000);
  reg_read(REG_NEXT_FRAME, data);
  check(data == latest_build() + 1, $sformatf(
        "NEXT_FRAME %0d after the build of frame %0d", data, latest_build()));

  info("registers: tables change only at a commit");
  wait_word(30_000);
  add_queue(1, 0, TIER_BEST_EFFORT, policy_of(channels_of(0), 1), 200, 0, 1200, 0, 40, 5000);
  add_queue(9, 4, TIER_BEST_EFFORT, policy_of(channels_of(4), 9), 200, 0, 1200, 0, 30, 5000);
  wait_ticks(3);
  commit(COMMIT_OK, 1);
  wait_ticks(env.tables.map_lead + 2);

  info("registers: map lead changed while disabled");
  set_enable(0);
  wait_ticks(2);
  reg_write(REG_MAP_LEAD, 32'd3);
  for (int c = 0; c < NUM_CHANNELS; c++) headers_before[c] = env.sinks[c].normal_headers.size();
  set_enable(1);
  wait_ticks(6);
  u_host.read_expect(REG_MAP_LEAD, 32'd3, 32'hF);
  for (int c = 0; c < NUM_CHANNELS; c++) check_frame_sequence(c, headers_before[c]);
  expect_outcomes(8 * NUM_CHANNELS);
  expect_strobes();
endtask
