// Smoke test

// A few ONUs with fixed and assured service, maps bit-exact over 8 frames
task automatic test_smoke();
  setup_basic();
  start_building();
  wait_ticks(env.tables.map_lead + 10);
  info($sformatf("smoke: %0d maps compared", env.maps_compared));
  expect_outcomes(8 * NUM_CHANNELS);
  expect_strobes();
  check(env.dynamic_grants.size() > 0, "dynamic grants were issued");
endtask
