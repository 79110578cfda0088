// Testbench sequences

// Reset pins change just after a falling clock edge, so the release cycle is the one the pin
// rises in

// Hold both domains in reset, then release them
task automatic reset_both();
  rst_core_n = 0;
  rst_word_n = 0;
  repeat (20) @(negedge clk_core);
  @(negedge clk_word);
  #100;
  rst_word_n = 1;
  @(negedge clk_core);
  #100;
  rst_core_n = 1;
  wait_frame_start();
endtask

// Reset the core domain alone
task automatic reset_core(int unsigned cycles = 16);
  @(negedge clk_core);
  #100;
  info("core reset");
  rst_core_n = 0;
  env.core_reset();
  repeat (cycles) @(negedge clk_core);
  #100;
  rst_core_n = 1;
endtask

task automatic wait_core(int unsigned cycles);
  repeat (cycles) @(negedge clk_core);
endtask

task automatic wait_frame_start();
  int unsigned target;
  target = frame_starts + 1;
  while (frame_starts < target) @(negedge clk_core);
endtask

// Wait until the model has seen the given number of further frame ticks
task automatic wait_ticks(int unsigned count);
  int unsigned target;
  target = ticks_done + count;
  while (ticks_done < target) @(negedge clk_core);
endtask

// Wait for the next word clock cycle that shows the given word
task automatic wait_word(int unsigned position);
  @(negedge clk_word);
  while (word_count != position) @(negedge clk_word);
endtask

// ---------------------------------------------------------------------------
// Registers and tables
// ---------------------------------------------------------------------------

task automatic reg_write(bit [15:0] address, bit [31:0] data);
  u_host.write_expect(address, data, RESP_OKAY);
endtask

task automatic reg_read(bit [15:0] address, output bit [31:0] data);
  bit [1:0] response;
  u_host.read(address, data, response);
  check(response == RESP_OKAY, $sformatf("read of 0x%04h returned response %0d", address, response
        ));
endtask

task automatic write_profile(int unsigned index, profile_entry_t entry);
  bit [63:0] bits;
  bits = entry;
  reg_write(16'(TABLE_PROFILE + index * 8), bits[31:0]);
  reg_write(16'(TABLE_PROFILE + index * 8 + 4), bits[63:32]);
endtask

task automatic write_onu(int unsigned index, onu_entry_t entry);
  reg_write(16'(TABLE_ONU + index * 4), 32'(entry));
endtask

task automatic write_periodic(int unsigned channel, int unsigned index, periodic_entry_t entry);
  bit [63:0] bits;
  bits = entry;
  reg_write(16'(TABLE_PERIODIC + channel * CHANNEL_STRIDE + index * 8), bits[31:0]);
  reg_write(16'(TABLE_PERIODIC + channel * CHANNEL_STRIDE + index * 8 + 4), bits[63:32]);
endtask

task automatic write_eqd(int unsigned channel, int unsigned onu, int unsigned value);
  reg_write(16'(TABLE_EQD + channel * CHANNEL_STRIDE + onu * 4), 32'(value));
endtask

task automatic write_service(int unsigned queue, service_entry_t entry);
  bit [127:0] bits;
  bits = entry;
  for (int w = 0; w < 4; w++) reg_write(16'(TABLE_SERVICE + queue * 16 + w * 4), bits[32*w+:32]);
endtask

// ---------------------------------------------------------------------------
// Commits
// ---------------------------------------------------------------------------

localparam bit [15:0] REG_COMMIT_FRAME = 16'h009C;

// Wait until the model has ticked for every frame start seen so far
task automatic wait_model_settled();
  while (ticks_done < frame_starts) @(negedge clk_core);
endtask

// Swap the table mirror at the tick at which the model swaps, so the checks that read the mirror
// at that tick already see the new tables
task automatic follow_commit_swap(int unsigned swaps_before);
  fork
    begin
      while (model.commit_swaps == swaps_before && model.commit_pending()) begin
        if (model.swaps_at_next_tick() && !env.tables.swap_pending) env.tables.commit_accepted();
        @(negedge clk_core);
      end
      if (model.commit_swaps != swaps_before) begin
        check(!env.tables.swap_pending, "table mirror swapped with the model");
      end
    end
  join_none
endtask

// Compare the commit registers with the model
task automatic check_commit_registers(string label);
  bit [31:0] data;
  reg_read(REG_COMMIT_STATUS, data);
  check(data[3:0] == model.commit_status(), $sformatf(
        "%s: COMMIT_STATUS %0d, model %0d", label, data[3:0], model.commit_status()));
  reg_read(REG_COMMIT_FRAME, data);
  check(data == model.commit_frame(), $sformatf(
        "%s: COMMIT_FRAME %0d, model %0d", label, data, model.commit_frame()));
  reg_read(REG_STATUS, data);
  check(data[3] == model.commit_pending(), $sformatf(
        "%s: STATUS.commit_pending %0d, model %0d", label, data[3], model.commit_pending()));
endtask

// Request a commit and wait through ticks for its acceptance or refusal. With wait_swap set, or
// with building disabled, also wait until the new tables are in force.
task automatic commit(commit_status_e expected = COMMIT_OK, bit wait_swap = 0);
  bit [31:0] status;
  int unsigned starts_before;
  int unsigned swaps_before;

  // Start early in a frame, so the checks finish before the next tick as the model assumes
  while (word_count < 300 || word_count > 20_000) @(negedge clk_core);
  wait_model_settled();
  starts_before = frame_starts;
  swaps_before  = model.commit_swaps;
  reg_write(REG_COMMIT, 32'h1);
  follow_commit_swap(swaps_before);
  info($sformatf(
       "commit requested in frame %0d, checks take E = %0d",
       current_frame,
       model.next_frame() + COMMIT_AHEAD
       ));
  check(model.commit_status() == ((expected == COMMIT_OK) ? COMMIT_PENDING : expected), $sformatf(
        "model gives status %0d after its checks, test expects %0d", model.commit_status(), expected
        ));

  // Poll until acceptance at the next tick or a refusal
  do begin
    reg_read(REG_COMMIT_STATUS, status);
  end while (status[3:0] == COMMIT_PENDING && frame_starts < starts_before + 3);
  wait_model_settled();
  check(status[3:0] == expected, $sformatf("commit status %0d, expected %0d", status[3:0], expected
        ));
  check(status[3:0] == COMMIT_PENDING || status[3:0] == model.commit_status(), $sformatf(
        "commit status %0d, model %0d", status[3:0], model.commit_status()));
  if (status[3:0] != COMMIT_OK) return;
  check(frame_starts == starts_before + 1, $sformatf(
        "commit accepted at the first tick after the request, %0d ticks later",
        frame_starts - starts_before
        ));
  check_commit_registers("commit accepted");
  info($sformatf(
       "commit accepted in frame %0d, effective from frame %0d", current_frame, model.commit_frame()
       ));
  if (wait_swap) wait_commit_done();
endtask

// Wait through ticks until the model has swapped the accepted commit
task automatic wait_commit_done();
  int unsigned ticks;
  ticks = 0;
  while (model.commit_pending() && ticks < 2 * COMMIT_AHEAD + MAX_LEAD) begin
    wait_ticks(1);
    ticks++;
  end
  check(!model.commit_pending(), "accepted commit swapped within the expected ticks");
  check_commit_registers("commit swapped");
  info($sformatf(
       "commit in force from frame %0d, swapped in receiver frame %0d",
       model.commit_frame(),
       model.commit_swap_frame
       ));
endtask

task automatic set_enable(bit enable);
  reg_write(REG_CONTROL, 32'(enable));
endtask

// Event FIFO entries as a host reads them. The frame is read only while host_drain_frames is set.
typedef struct {
  bit [7:0]  kind;
  bit [15:0] id;
  bit [19:0] data;
  bit [15:0] frame;
} host_event_t;

host_event_t host_events[$];
bit host_drain_running;
bit host_drain_frames;

// Pop every event with its data into host_events
task automatic host_drain_once();
  bit [31:0] event_word;
  bit [31:0] data;
  bit [31:0] frame;
  host_event_t item;
  for (int i = 0; i < 200; i++) begin
    u_host.read_event(event_word, data, frame, host_drain_frames);
    if (!event_word[31]) break;
    item.kind  = event_word[23:16];
    item.id    = event_word[15:0];
    item.data  = data[19:0];
    item.frame = frame[15:0];
    host_events.push_back(item);
  end
endtask

// Drain the event FIFO in the background every few thousand core cycles, as an interrupt
// handler would, until the test ends
task automatic start_host_drain(int unsigned interval = 4000);
  if (host_drain_running) return;
  host_drain_running = 1;
  info($sformatf("host drains the event FIFO every %0d core cycles", interval));
  fork
    while (!ending) begin
      wait_core(interval);
      if (rst_core_n) host_drain_once();
    end
  join_none
endtask

// Pop the event FIFO until it is empty
task automatic drain_events(output bit [7:0] types[$], output bit [15:0] ids[$]);
  bit [31:0] event_word;
  types = {};
  ids   = {};
  for (int i = 0; i < 200; i++) begin
    reg_read(REG_EVENT_LO, event_word);
    if (!event_word[31]) break;
    types.push_back(event_word[23:16]);
    ids.push_back(event_word[15:0]);
  end
endtask

function automatic int unsigned count_events(bit [7:0] types[$], bit [15:0] ids[$],
                                             event_type_e kind, int id = -1);
  int unsigned count;
  count = 0;
  foreach (types[i]) begin
    if (types[i] == kind && (id < 0 || ids[i] == id)) count++;
  end
  return count;
endfunction

// ---------------------------------------------------------------------------
// Population
// ---------------------------------------------------------------------------

// Four burst profiles with distinct strobe offsets
task automatic setup_profiles();
  profile_entry_t profile;
  profile = '0;
  profile.guard = 8;
  profile.preamble = 16;
  profile.delimiter = 4;
  profile.rx_reset_offset = 28;
  profile.agc_reset_offset = 22;
  profile.cdr_lock_offset = 12;
  write_profile(0, profile);
  profile.guard = 12;
  profile.preamble = 24;
  profile.delimiter = 4;
  profile.rx_reset_offset = 40;
  profile.agc_reset_offset = 33;
  profile.cdr_lock_offset = 20;
  write_profile(1, profile);
  profile.guard = 6;
  profile.preamble = 10;
  profile.delimiter = 2;
  profile.rx_reset_offset = 18;
  profile.agc_reset_offset = 15;
  profile.cdr_lock_offset = 7;
  write_profile(2, profile);
  profile.guard = 16;
  profile.preamble = 40;
  profile.delimiter = 8;
  profile.rx_reset_offset = 64;
  profile.agc_reset_offset = 51;
  profile.cdr_lock_offset = 30;
  write_profile(3, profile);
endtask

function automatic bit [1:0] channels_of(int unsigned onu);
  if (NUM_CHANNELS == 1) return 2'b01;
  if (onu % 4 == 3) return 2'b11;
  return (onu % 2 == 0) ? 2'b01 : 2'b10;
endfunction

function automatic channel_policy_e policy_of(bit [1:0] channels, int unsigned queue);
  if (NUM_CHANNELS == 1 || channels == 2'b01) return POLICY_CH0;
  if (channels == 2'b10) return POLICY_CH1;
  return (queue % 2 == 0) ? POLICY_BOTH_CH0 : POLICY_BOTH_CH1;
endfunction

// Activate an ONU and load the EqD it holds now
task automatic write_onu_tables(int unsigned onu, int unsigned profile, bit [1:0] channels);
  onu_entry_t entry;
  entry.active   = 1;
  entry.channels = channels;
  entry.profile  = profile;
  write_onu(onu, entry);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (channels[c]) write_eqd(c, onu, env.onus.eqd_at(c, onu, '1));
  end
endtask

// Place an ONU on the fiber, then activate it
task automatic add_onu(int unsigned onu, int unsigned profile, bit [1:0] channels,
                       int unsigned delay_words, int unsigned fraction, int drift);
  env.onus.set_fiber(onu, delay_words, fraction, drift, current_frame);
  write_onu_tables(onu, profile, channels);
endtask

// Place an ONU at a random distance without drift, or keep its fiber
task automatic add_random_onu(int unsigned onu, int unsigned profile, bit [1:0] channels,
                              bit new_fiber = 1);
  if (new_fiber) begin
    add_onu(onu, profile, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0), 0);
  end else begin
    write_onu_tables(onu, profile, channels);
  end
endtask

// Write a service entry, rates in whole words per frame, and start its traffic
task automatic add_queue(int unsigned queue, int unsigned onu, tier_e tier, channel_policy_e policy,
                         int unsigned weight, int unsigned fixed_words, int unsigned burst_words,
                         int unsigned assured_words, int unsigned max_words,
                         int unsigned bytes_per_frame, bit saturate = 0);
  service_entry_t entry;
  entry = '0;
  entry.valid = 1;
  entry.onu = onu;
  entry.tier = tier;
  entry.policy = policy;
  entry.weight = weight;
  entry.fixed_rate = fixed_words;
  entry.burst_size = burst_words;
  entry.assured_rate = assured_words << RATE_FRAC_W;
  entry.max_rate = max_words << RATE_FRAC_W;
  write_service(queue, entry);
  env.onus.rate[queue] = bytes_per_frame;
  env.onus.saturated[queue] = saturate;
endtask

task automatic add_periodic(int unsigned channel, int unsigned index, periodic_kind_e kind,
                            int unsigned queue, int unsigned onu, int unsigned offset,
                            int unsigned length, int unsigned period_log2 = 0,
                            int unsigned phase = 0);
  periodic_entry_t entry;
  entry = '0;
  entry.kind = kind;
  entry.queue = queue;
  entry.period_log2 = period_log2;
  entry.phase = phase;
  entry.onu = onu;
  entry.offset = offset;
  entry.length = length;
  write_periodic(channel, index, entry);
endtask

// Eight ONUs with fixed, assured and best-effort queues. With onus clear the profile, ONU and
// periodic tables are left alone, and with queues clear the service table is.
task automatic setup_basic(bit new_fibers = 1, bit onus = 1, bit queues = 1);
  int unsigned next_entry[TB_CHANNELS];
  bit [1:0] channels;
  channel_policy_e policy;
  int unsigned home;
  if (onus) begin
    setup_profiles();
    reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  end
  next_entry[0] = 0;
  next_entry[1] = 0;
  for (int o = 0; o < 8; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    if (onus) add_random_onu(o, o % 4, channels, new_fibers);
    policy = policy_of(channels, 2 * o);
    if (o < 4) begin
      if (queues) add_queue(2 * o, o, TIER_NON_ASSURED, policy, 16, 200, 1200, 100, 600, 4000);
      if (onus) begin
        add_periodic(home, next_entry[home], PERIODIC_FIXED, 2 * o, o, 2000 + 6000 * o, 200);
      end
      next_entry[home]++;
    end else if (queues) begin
      add_queue(2 * o, o, TIER_NON_ASSURED, policy, 16, 0, 1200, 300, 800, 3000);
    end
    if (queues) begin
      add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels, 2 * o + 1), 1 + $urandom_range(
                63, 0), 0, 1200, 0, 1000, 5000);
    end
  end
endtask

// Commit the tables, enable building and run until maps flow
task automatic start_building();
  commit();
  set_enable(1);
  info("building enabled");
endtask

// Check the map outcomes counted so far
task automatic expect_outcomes(int unsigned min_normal, int unsigned fallback = 0,
                               int unsigned lost = 0);
  check(env.measure.outcomes[COMMIT_NORMAL] >= min_normal, $sformatf(
        "%0d normal maps committed, at least %0d expected",
        env.measure.outcomes[COMMIT_NORMAL],
        min_normal
        ));
  check(env.measure.outcomes[COMMIT_FALLBACK] == fallback, $sformatf(
        "%0d fallback maps, %0d expected", env.measure.outcomes[COMMIT_FALLBACK], fallback));
  check(env.measure.outcomes[COMMIT_LOST] == lost, $sformatf(
        "%0d lost frames, %0d expected", env.measure.outcomes[COMMIT_LOST], lost));
endtask

// Check that strobes were exercised and all were exact
task automatic expect_strobes();
  check(env.measure.strobes_expected > 0, "strobes were expected and checked");
  check(env.measure.strobe_errors == 0, $sformatf("%0d strobe errors", env.measure.strobe_errors));
endtask

// Sum the dynamic words the maps granted to a queue so far
function automatic int unsigned dynamic_so_far(int unsigned queue);
  return env.dynamic_grants.exists(queue) ? env.dynamic_grants[queue] : 0;
endfunction

// Latest frame the model has built
function automatic longint unsigned latest_build();
  longint unsigned latest;
  latest = 0;
  foreach (env.builds[f]) if (f > latest) latest = f;
  return latest;
endfunction
