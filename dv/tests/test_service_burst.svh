// Service-burst commit test

// Request a commit and check that it is refused with the expected status and event
task automatic commit_refused(commit_status_e expected, string what);
  bit [ 7:0] types[$];
  bit [15:0] ids  [$];
  info($sformatf("service_burst: %s", what));
  drain_events(types, ids);
  commit(expected);
  drain_events(types, ids);
  check(count_events(types, ids, EVT_COMMIT_REFUSED, expected) == 1, $sformatf(
        "EVT_COMMIT_REFUSED with status %0d raised once for %s", expected, what));
endtask

// Request a commit that passes and wait for its swap, because shadow writes are refused until then
task automatic commit_swapped(string what);
  info($sformatf("service_burst: %s", what));
  commit();
  wait_ticks(1);
endtask

// The SERVICE_BURST commit check: burst_size must cover the longest fixed periodic entry of its
// queue on every channel, and one frame of max_rate. Each refused commit changes nothing, and the
// tables accepted last are then built and compared with the model.
task automatic test_service_burst();
  localparam int unsigned BURST = 300;
  localparam int unsigned FIXED_OFFSET = 10_000;
  bit [1:0] channels;
  service_entry_t entry;

  setup_profiles();
  channels = (NUM_CHANNELS == 1) ? 2'b01 : 2'b11;
  add_random_onu(0, 0, channels);
  add_queue(0, 0, TIER_NON_ASSURED, POLICY_CH0, 16, 100, BURST, 0, BURST, 2000);
  add_random_onu(1, 1, 2'b01);
  add_queue(4, 1, TIER_NON_ASSURED, POLICY_CH0, 16, 200, 1000, 0, 1000, 2000);
  add_periodic(0, 1, PERIODIC_FIXED, 4, 1, 30_000, 1000);

  // Fixed entry one word longer than the burst size
  add_periodic(0, 0, PERIODIC_FIXED, 0, 0, FIXED_OFFSET, BURST + 1);
  commit_refused(COMMIT_SERVICE_BURST, "fixed entry one word longer than the burst size");

  // A failing rate check comes first in the order of checks
  add_queue(0, 0, TIER_NON_ASSURED, POLICY_CH0, 16, 100, BURST, 250, BURST, 2000);
  commit_refused(COMMIT_SERVICE_RATE, "rate and burst checks failing together");

  // Only valid service entries are checked
  entry = env.tables.service_shadow[0];
  entry.valid = 0;
  write_service(0, entry);
  commit_swapped("longer fixed entry of a queue that is not valid");

  // Equal lengths pass, and another queue's longer entry does not count
  add_queue(0, 0, TIER_NON_ASSURED, POLICY_CH0, 16, 100, BURST, 0, BURST, 2000);
  add_periodic(0, 0, PERIODIC_FIXED, 0, 0, FIXED_OFFSET, BURST);
  commit_swapped("fixed entry as long as the burst size");

  // One frame of max_rate above the burst size
  add_queue(0, 0, TIER_NON_ASSURED, POLICY_CH0, 16, 100, BURST, 0, BURST + 1, 2000);
  commit_refused(COMMIT_SERVICE_BURST, "max_rate one word above the burst size");
  add_queue(0, 0, TIER_NON_ASSURED, POLICY_CH0, 16, 100, BURST, 0, BURST, 2000);

  // Entries of channel 1 count too
  if (NUM_CHANNELS == 2) begin
    add_periodic(1, 0, PERIODIC_FIXED, 0, 0, FIXED_OFFSET, BURST + 1);
    commit_refused(COMMIT_SERVICE_BURST, "channel 1 fixed entry one word longer than the burst");
    add_periodic(1, 0, PERIODIC_FIXED, 0, 0, FIXED_OFFSET, BURST);
  end

  // A fronthaul entry is not a fixed entry
  add_random_onu(2, 2, 2'b01);
  add_queue(8, 2, TIER_FRONTHAUL, POLICY_CH0, 16, 0, BURST, 0, BURST, 0);
  add_periodic(0, 2, PERIODIC_FRONTHAUL, 8, 2, 40_000, BURST + 100);
  commit_swapped("fronthaul entry longer than its queue's burst size");

  // Build with the accepted tables
  set_enable(1);
  wait_ticks(env.tables.map_lead + 6);
  expect_outcomes(4 * NUM_CHANNELS);
  expect_strobes();
endtask
