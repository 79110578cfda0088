// Map lead test

// Maps bit-exact and built once each, in order, at every map lead from 2 to 8, each set after
// two ticks with building disabled, or as many as +lead_disabled_ticks asks for
task automatic test_map_lead();
  int unsigned headers_before[TB_CHANNELS];
  int unsigned disabled_ticks;

  if (!$value$plusargs("lead_disabled_ticks=%d", disabled_ticks)) disabled_ticks = 2;
  setup_basic();
  start_building();
  wait_ticks(env.tables.map_lead + 2);

  for (int unsigned lead = MIN_LEAD; lead <= MAX_LEAD; lead++) begin
    info($sformatf("map_lead: lead %0d", lead));
    set_enable(0);
    wait_ticks(disabled_ticks);
    reg_write(REG_MAP_LEAD, 32'(lead));
    for (int c = 0; c < NUM_CHANNELS; c++) headers_before[c] = env.sinks[c].normal_headers.size();

    // Let the first maps of this lead commit before the next change
    set_enable(1);
    wait_ticks(4);
    u_host.read_expect(REG_MAP_LEAD, 32'(lead), 32'hF);
    for (int c = 0; c < NUM_CHANNELS; c++) check_frame_sequence(c, headers_before[c]);
  end

  wait_ticks(MAX_LEAD + 2);
  expect_outcomes(4 * (MAX_LEAD - MIN_LEAD + 1) * NUM_CHANNELS);
  expect_strobes();
endtask
