// Word resets alone in the build of a frame

localparam int unsigned RESTART_BUILD_DEADLINE = 18_000;
localparam int unsigned RESTART_BUILD_WORDS_MIN = 3;
localparam int unsigned RESTART_BUILD_WORDS_MAX = 8;
localparam int unsigned RESTART_BUILD_TICKS = 2;
localparam int unsigned RESTART_BUILD_FIRST_MAPS = 2;

// Check that the first maps of a new timeline show their header within the build budget of the
// frame start that started their build
task automatic restart_build_first_maps(longint unsigned first_frame, string label);
  longint unsigned frame;
  longint unsigned cycles;
  for (int k = 0; k < RESTART_BUILD_FIRST_MAPS; k++) begin
    frame = first_frame + k;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!env.builds.exists(
              frame
          ) || !env.sinks[c].frames.exists(
              frame
          ) || !env.sinks[c].frames[frame].valid_seen) begin
        check(0, $sformatf("%s: channel %0d map of frame %0d never offered", label, c, frame));
        continue;
      end
      cycles = env.sinks[c].frames[frame].first_valid_cycle - env.builds[frame].tick_cycle;
      check(cycles <= BUILD_BUDGET, $sformatf(
            "%s: channel %0d map of frame %0d offered %0d core cycles after its frame start",
            label,
            c,
            frame,
            cycles
            ));
    end
  end
endtask

// Drop the word reset pin a number of core cycles after a frame start, so that the restart cuts
// the build that the frame tick started, then follow the new timeline for a few ticks
task automatic restart_build_round(int unsigned offset);
  int unsigned words;
  longint unsigned first_frame;
  longint unsigned restart_seen;
  string label;

  words = $urandom_range(RESTART_BUILD_WORDS_MAX, RESTART_BUILD_WORDS_MIN);
  wait_frame_start();
  label = $sformatf("restart_build: reset %0d cycles after the start of frame %0d", offset,
                    current_frame);
  info($sformatf(
       "%s, %0d words long, building frame %0d", label, words, current_frame + env.tables.map_lead
       ));
  restart_at(frame_start_cycle + offset, 0, words);
  restart_seen = restart_cycle;
  u_host.tick_guard = 1;

  // Follow the new timeline, whose maps the environment compares with the model at each tick
  wait_ticks(1);
  first_frame = model.last_built_frame();
  info($sformatf(
       "%s: first build of frame %0d, %0d core cycles after the restart",
       label,
       first_frame,
       longint'(frame_start_cycle) - longint'(restart_seen)
       ));
  wait_ticks(RESTART_BUILD_TICKS);
  restart_build_first_maps(first_frame, label);
endtask

// Word resets alone at core cycles spread over the first 2,500 cycles of a build, at the least
// map lead with report traffic. Every restart drops the build it cuts and returns the allocator
// to fixed values, so every map of each new timeline is compared with the model, no build may
// overrun MAP_DEADLINE, and the first maps of each timeline must be built within 18,000 cycles.
// +offset_group=0 or 1 runs every other offset of the list, from the first or the second, and
// without it every offset runs.
task automatic test_restart_build();
  int unsigned all_offsets[$] = {5, 12, 40, 150, 300, 700, 1073, 1600, 2500};
  int unsigned offsets[$];
  int unsigned group;
  int unsigned host_from;
  int unsigned overruns;
  int unsigned lost;
  int unsigned restarts;

  offsets = {};
  if (!$value$plusargs("offset_group=%d", group)) group = 2;
  foreach (all_offsets[i]) if (group > 1 || i % 2 == group) offsets.push_back(all_offsets[i]);
  setup_basic();
  reg_write(REG_MAP_LEAD, 32'(MIN_LEAD));
  reg_write(REG_MAP_DEADLINE, 32'(RESTART_BUILD_DEADLINE));
  start_building();
  start_host_drain();
  wait_ticks(env.tables.map_lead + 3);
  host_from = host_events.size();

  foreach (offsets[i]) restart_build_round(offsets[i] + $urandom_range(2, 0));

  // Read the events of the last timeline, then judge the run
  wait_core(5000);
  host_drain_once();
  overruns = 0;
  lost = 0;
  restarts = 0;
  for (int i = host_from; i < host_events.size(); i++) begin
    if (host_events[i].kind == EVT_BUILD_OVERRUN) overruns++;
    if (host_events[i].kind == EVT_MAP_LOST) lost++;
    if (host_events[i].kind == EVT_TIMELINE_RESTART) restarts++;
  end
  check(overruns == 0 && lost == 0, $sformatf(
        "restart_build: %0d EVT_BUILD_OVERRUN and %0d EVT_MAP_LOST with MAP_DEADLINE at %0d",
        overruns,
        lost,
        RESTART_BUILD_DEADLINE
        ));
  check(restarts == offsets.size(), $sformatf(
        "restart_build: %0d EVT_TIMELINE_RESTART for %0d word resets", restarts, offsets.size()));

  // Without refunds the first sweep of each timeline nets nothing, however far the cut build got
  check(model.event_count(EVT_GRANT_REFUNDED) == 0, "restart_build: no grant refunded");
  check(env.measure.emission_over_budget == 0, $sformatf(
        "restart_build: %0d maps offered more than %0d cycles after their frame start",
        env.measure.emission_over_budget,
        BUILD_BUDGET
        ));
  expect_outcomes(offsets.size() * RESTART_BUILD_TICKS * NUM_CHANNELS, 0, 0);
  expect_strobes();
endtask
